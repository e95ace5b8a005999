// PHV buffer concurrent assertions

module gdp_prs_out_sva
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_phv_valid,
    input logic      [        PHV_W-1:0] i_phv,
    input phv_info_t                     i_info,
    input logic                          i_csum_valid,
    input csum_t                         i_csum,
    input logic                          i_phv_ready,
    input logic                          i_out_valid,
    input logic      [        PHV_W-1:0] i_out_data,
    input logic      [NUM_INSTANCES-1:0] i_out_bitmap,
    input logic      [   PROG_IDX_W-1:0] i_out_prog,
    input logic      [     OFFSET_W-1:0] i_out_offset,
    input logic      [       CSUM_W-1:0] i_out_l4_csum,
    input logic      [       CSUM_W-1:0] i_out_l4_sum,
    input logic                          i_out_error,
    input logic      [   CAUSE_BITS-1:0] i_out_cause,
    input logic                          i_advance
);

  localparam int unsigned OUT_W = PHV_W + NUM_INSTANCES + PROG_IDX_W + OFFSET_W + 2 * CSUM_W + 1 +
      CAUSE_BITS;
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] WAIT_BOUND = WAIT_W'(2);

  logic      [       1:0] o_count;
  logic                   o_fresh;
  logic                   o_expect_valid;
  logic                   o_expect_advance;
  logic                   o_watching;
  logic                   o_ahead;
  logic                   o_watch_fresh;
  logic      [ OUT_W-1:0] o_watch_word;
  logic      [WAIT_W-1:0] o_waits;
  logic      [ PHV_W-1:0] o_watch_phv;
  phv_info_t              o_watch_info;
  csum_t                  o_watch_csum;
  logic      [ OUT_W-1:0] out_word;
  logic                   take;

  // Watch the next PHV taken in whenever none is watched
  gdp_prs_out_track #(
      .WAIT_W(WAIT_W)
  ) u_track (
      .*,
      .i_pick(1'b1)
  );

  assign out_word = {
    i_out_data,
    i_out_bitmap,
    i_out_prog,
    i_out_offset,
    i_out_l4_csum,
    i_out_l4_sum,
    i_out_error,
    i_out_cause
  };
  assign take = i_out_valid & i_phv_ready;

  // Check the neighbours' timing
  a_csum_after_phv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_csum_valid == o_fresh);
  a_phv_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fresh |-> !i_phv_valid);

  // Check the properties
  a_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance == o_expect_advance);
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid == o_expect_valid);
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
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_watching |-> o_waits < WAIT_BOUND);
  a_stall_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance && i_phv_ready |=> i_advance);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= 2'd2);

endmodule

bind gdp_prs_out gdp_prs_out_sva u_out_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_phv_valid  (i_phv_valid),
    .i_phv        (i_phv),
    .i_info       (i_info),
    .i_csum_valid (i_csum_valid),
    .i_csum       (i_csum),
    .i_phv_ready  (i_phv_ready),
    .i_out_valid  (o_phv_valid),
    .i_out_data   (o_phv_data),
    .i_out_bitmap (o_phv_bitmap),
    .i_out_prog   (o_phv_prog),
    .i_out_offset (o_phv_offset),
    .i_out_l4_csum(o_phv_l4_csum),
    .i_out_l4_sum (o_phv_l4_sum),
    .i_out_error  (o_phv_error),
    .i_out_cause  (o_phv_cause),
    .i_advance    (o_advance)
);
