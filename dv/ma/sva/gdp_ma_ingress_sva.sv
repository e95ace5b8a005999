// Ingress concurrent assertions

module gdp_ma_ingress_sva
  import gdp_pkg::NUM_INSTANCES;
  import gdp_pkg::PROG_IDX_W;
  import gdp_pkg::OFFSET_W;
  import gdp_pkg::CSUM_W;
  import gdp_pkg::NUM_BANKS;
  import gdp_ma_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_phv_valid,
    input logic                         i_phv_ready,
    input logic     [NUM_INSTANCES-1:0] i_phv_bitmap,
    input logic     [   PROG_IDX_W-1:0] i_phv_prog,
    input logic     [     OFFSET_W-1:0] i_phv_offset,
    input logic     [       CSUM_W-1:0] i_phv_l4_csum,
    input logic     [       CSUM_W-1:0] i_phv_l4_sum,
    input logic                         i_phv_error,
    input logic                         i_advance,
    input logic                         i_active_bank,
    input ma_cfg_t  [    NUM_BANKS-1:0] i_cfg,
    input logic                         i_clearing,
    input logic                         i_ra_busy,
    input logic                         i_ra_write,
    input slot_t    [       LAST_CYC:0] i_slot,
    input ma_meta_t                     i_carry_meta
);

  localparam logic [RA_WAIT_W-1:0] RA_LIMIT = RA_WAIT_W'(RA_WAIT_SLOTS);

  ma_meta_t                 meta;
  logic                     accept;
  logic                     pass;
  logic     [   LAST_CYC:0] slot_valid;
  logic                     watched_at_end;

  logic                     o_phv_admit;
  logic                     o_ra_admit;
  logic                     o_opportunity;
  logic                     o_phv_waited;
  logic                     o_ra_pending;
  logic                     o_accepted;
  logic                     o_picked;
  logic     [          1:0] o_waiting;
  logic     [          1:0] o_level;
  logic     [RA_WAIT_W-1:0] o_ra_count;
  logic                     o_watch_idle;
  logic                     o_watch_waiting;
  logic                     o_watch_in_slot;
  logic     [          1:0] o_watch_ahead;
  logic     [          3:0] o_watch_cycle;
  ma_meta_t                 o_watch_meta;
  logic                     o_watch_bank;
  logic                     o_watch_pass;

  always_comb begin
    meta.error   = i_phv_error;
    meta.l4_sum  = i_phv_l4_sum;
    meta.l4_csum = i_phv_l4_csum;
    meta.offset  = i_phv_offset;
    meta.prog    = i_phv_prog;
    meta.bitmap  = i_phv_bitmap;
  end

  assign accept = i_phv_valid & i_phv_ready;
  assign pass = ((i_phv_bitmap & i_cfg[i_active_bank].gw_mask) == i_cfg[i_active_bank].gw_value) &&
      !i_phv_error;

  // Watch the next PHV accepted whenever none is watched
  gdp_ma_ingress_track u_track (
      .*,
      .i_accept(accept),
      .i_meta  (meta),
      .i_bank  (i_active_bank),
      .i_pass  (pass),
      .i_pick  (1'b1)
  );

  always_comb begin
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      slot_valid[cycle] = i_slot[cycle].valid;
    end
  end

  assign watched_at_end = o_watch_in_slot && (o_watch_cycle == 4'(CYC_WRITE_BACK));

  // Check admission, order and the skid
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_valid & (slot_valid >> 1)) == '0);
  a_admit_has_phv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phv_admit |-> o_phv_waited);
  a_admit_in_opportunity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_phv_admit || o_ra_admit |-> o_opportunity);
  a_opportunity_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_opportunity && o_phv_waited |-> o_phv_admit || o_ra_admit);
  a_skid_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level <= 2'd2);
  a_waiting_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_waiting <= o_level);
  a_watch_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_watch_in_slot |-> i_slot[o_watch_cycle].valid &&
      i_slot[o_watch_cycle].kind == SLOT_PHV && i_slot[o_watch_cycle].bank == o_watch_bank &&
      i_slot[o_watch_cycle].apply == o_watch_pass);
  a_watch_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_at_end |-> i_carry_meta == o_watch_meta);

  // Check the register access slot
  a_ra_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ra_admit |-> o_ra_pending);
  a_ra_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ra_admit |-> i_slot[CYC_ADMIT].kind == ($past(
      i_ra_write
  ) ? SLOT_REG_WRITE : SLOT_REG_READ));
  a_ra_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_opportunity && o_ra_pending && !o_phv_waited |-> o_ra_admit);
  a_ra_urgent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_opportunity && o_ra_pending && o_ra_count == RA_LIMIT |-> o_ra_admit);
  a_ra_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ra_count <= RA_LIMIT);

endmodule

bind gdp_ma_ingress gdp_ma_ingress_sva u_ingress_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_phv_valid  (i_phv_valid),
    .i_phv_ready  (o_phv_ready),
    .i_phv_bitmap (i_phv_bitmap),
    .i_phv_prog   (i_phv_prog),
    .i_phv_offset (i_phv_offset),
    .i_phv_l4_csum(i_phv_l4_csum),
    .i_phv_l4_sum (i_phv_l4_sum),
    .i_phv_error  (i_phv_error),
    .i_advance    (i_advance),
    .i_active_bank(i_active_bank),
    .i_cfg        (i_cfg),
    .i_clearing   (i_clearing),
    .i_ra_busy    (i_ra_busy),
    .i_ra_write   (i_ra_write),
    .i_slot       (o_slot),
    .i_carry_meta (o_carry_meta)
);
