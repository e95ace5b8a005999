// Output buffer concurrent assertions

module gdp_ma_out_sva
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input logic     [        PHV_W-1:0] i_phv,
    input ma_meta_t                     i_meta,
    input logic                         i_advance,
    input logic                         i_phv_ready,
    input logic                         i_out_valid,
    input logic     [        PHV_W-1:0] i_out_data,
    input logic     [NUM_INSTANCES-1:0] i_out_bitmap,
    input logic     [   PROG_IDX_W-1:0] i_out_prog,
    input logic     [     OFFSET_W-1:0] i_out_offset,
    input logic     [       CSUM_W-1:0] i_out_l4_csum,
    input logic     [       CSUM_W-1:0] i_out_l4_sum,
    input logic                         i_out_error
);

  localparam int unsigned OUT_W = PHV_W + $bits(ma_meta_t);

  logic [      1:0] o_count;
  logic             o_watching;
  logic             o_ahead;
  logic [OUT_W-1:0] o_watch_word;
  logic [OUT_W-1:0] in_word;
  logic [OUT_W-1:0] out_word;
  logic             take;

  // Watch the next PHV pushed whenever none is watched
  gdp_ma_out_track u_track (
      .*,
      .i_word(in_word),
      .i_pick(1'b1)
  );

  assign in_word = {
    i_phv, i_meta.bitmap, i_meta.prog, i_meta.offset, i_meta.l4_csum, i_meta.l4_sum, i_meta.error
  };
  assign out_word = {
    i_out_data, i_out_bitmap, i_out_prog, i_out_offset, i_out_l4_csum, i_out_l4_sum, i_out_error
  };
  assign take = i_out_valid & i_phv_ready;

  // Check that cycle 8 holds during a stall
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_advance |=> i_valid);
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_advance |=> $stable(
      in_word
  ));

  // Check the properties
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= 2'd2);
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid == (o_count != '0));
  a_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance == (o_count != 2'd2));
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !i_phv_ready |=> i_out_valid);
  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid && !i_phv_ready |=> $stable(
      out_word
  ));
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && o_watching && !o_ahead |-> out_word == o_watch_word);

endmodule

bind gdp_ma_out gdp_ma_out_sva u_out_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_phv        (i_phv),
    .i_meta       (i_meta),
    .i_advance    (o_advance),
    .i_phv_ready  (i_phv_ready),
    .i_out_valid  (o_phv_valid),
    .i_out_data   (o_phv_data),
    .i_out_bitmap (o_phv_bitmap),
    .i_out_prog   (o_phv_prog),
    .i_out_offset (o_phv_offset),
    .i_out_l4_csum(o_phv_l4_csum),
    .i_out_l4_sum (o_phv_l4_sum),
    .i_out_error  (o_phv_error)
);
