// PHV buffer observer

module gdp_prs_out_track
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
#(
    parameter int unsigned WAIT_W = 2,
    localparam int unsigned OUT_W  = PHV_W + NUM_INSTANCES + PROG_IDX_W + OFFSET_W + 2 * CSUM_W +
        1 + CAUSE_BITS
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_phv_valid,
    input logic      [PHV_W-1:0] i_phv,
    input phv_info_t             i_info,
    input csum_t                 i_csum,
    input logic                  i_phv_ready,
    input logic                  i_pick,

    // Handshake outputs of the buffer
    input logic i_out_valid,
    input logic i_advance,

    output logic      [       1:0] o_count,
    output logic                   o_fresh,
    output logic                   o_expect_valid,
    output logic                   o_expect_advance,
    output logic                   o_watching,
    output logic                   o_ahead,
    output logic                   o_watch_fresh,
    output logic      [ OUT_W-1:0] o_watch_word,
    output logic      [WAIT_W-1:0] o_waits,
    output logic      [ PHV_W-1:0] o_watch_phv,
    output phv_info_t              o_watch_info,
    output csum_t                  o_watch_csum
);

  logic                   alloc;
  logic                   take;
  logic      [       1:0] count_r;
  logic      [       1:0] count_after_take;
  logic                   fresh_r;
  logic                   watching_r;
  logic                   ahead_r;
  logic                   watch_fresh_r;
  logic      [WAIT_W-1:0] waits_r;
  logic      [ PHV_W-1:0] watch_phv_r;
  phv_info_t              watch_info_r;
  csum_t                  watch_csum_r;
  cause_t                 watch_cause;
  logic                   watch_error;

  // Count the entries from the handshakes alone
  assign alloc = i_phv_valid & i_advance;
  assign take = i_out_valid & i_phv_ready;
  assign count_after_take = count_r - 2'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      fresh_r <= 1'b0;
    end else begin
      count_r <= count_after_take + 2'(alloc);
      fresh_r <= alloc;
    end
  end

  // Offer the oldest entry once its checksum is in, a cycle after the newest one's PHV
  assign o_expect_valid   = (count_r != '0) & ~((count_r == 2'd1) & fresh_r);
  assign o_expect_advance = ~(i_phv_valid & (count_r == 2'd2));

  // Follow one picked PHV and the entry ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r    <= 1'b0;
      ahead_r       <= 1'b0;
      watch_fresh_r <= 1'b0;
      waits_r       <= '0;
    end else if (watching_r) begin
      watch_fresh_r <= 1'b0;
      if (take) begin
        watching_r <= ahead_r;
        ahead_r    <= 1'b0;
      end
      if (i_phv_ready && !(take && !ahead_r) && waits_r != '1) begin
        waits_r <= waits_r + 1'b1;
      end
    end else if (alloc && i_pick) begin
      watching_r    <= 1'b1;
      ahead_r       <= count_after_take[0];
      watch_fresh_r <= 1'b1;
      waits_r       <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watching_r && alloc && i_pick) begin
      watch_phv_r  <= i_phv;
      watch_info_r <= i_info;
    end
    if (watch_fresh_r) begin
      watch_csum_r <= i_csum;
    end
  end

  // Form the word the watched PHV must leave with
  always_comb begin
    watch_cause     = watch_info_r.cause;
    watch_cause.odd = watch_csum_r.odd;
    watch_error     = |watch_cause;
  end

  assign o_watch_word = {
    watch_phv_r,
    watch_info_r.bitmap,
    watch_error ? watch_info_r.err_prog : watch_info_r.prog,
    watch_info_r.offset,
    watch_csum_r.l4_csum,
    watch_csum_r.l4_sum,
    watch_error,
    watch_cause
  };

  assign o_count = count_r;
  assign o_fresh = fresh_r;
  assign o_watching = watching_r;
  assign o_ahead = ahead_r;
  assign o_watch_fresh = watch_fresh_r;
  assign o_waits = waits_r;
  assign o_watch_phv = watch_phv_r;
  assign o_watch_info = watch_info_r;
  assign o_watch_csum = watch_csum_r;

endmodule
