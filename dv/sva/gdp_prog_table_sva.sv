// Program table assertions

module gdp_prog_table_sva
  import gdp_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic  [APB_ADDR_W-1:0] i_paddr,
    input logic  [APB_DATA_W-1:0] i_pwdata,
    input logic  [           3:0] i_pstrb,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input prog_t                  i_rb_prog,
    input logic                   i_active_bank,
    input logic                   i_fire,
    input prog_t                  i_prog,

    // Entries of the packet's program in both banks
    input prog_t i_entry_bank0,
    input prog_t i_entry_bank1,

    // Internals named by the induction lemmas
    input logic                i_pkt_read,
    input prog_t               i_capture,
    input logic  [TABLE_W-1:0] i_read_word
);

  logic  bank;
  logic  serving;
  prog_t expect_prog;

  // Follow the active bank from the SWAP writes
  gdp_apb_regs_track u_regs_track (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pready      (i_pready),
      .i_pslverr     (i_pslverr),
      .i_rb_prog     (i_rb_prog),
      .i_slot        ('0),
      .i_stage_slot  ('0),
      .i_stage_policy('0),
      .i_wr_prog     ('0),
      .o_wait        (),
      .o_bank        (bank),
      .o_swap        (),
      .o_commit_end  (),
      .o_rules_ok    (),
      .o_slot_ok     (),
      .o_policy_ok   (),
      .o_word_ok     ()
  );

  // Check every packet's word
  gdp_prog_table_track u_table_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_fire   (i_fire),
      .i_entry  (bank ? i_entry_bank1 : i_entry_bank0),
      .i_pick   (1'b1),
      .o_serving(serving),
      .o_expect (expect_prog)
  );

  // Check the properties
  a_bank_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active_bank == bank);
  a_packet_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serving |-> i_prog == expect_prog);

  // Check the induction lemmas
  a_read_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serving && i_pkt_read |-> i_read_word[PROG_BITS-1:0] == expect_prog);
  a_captured_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serving && !i_pkt_read |-> i_capture == expect_prog);

endmodule

bind gdp_top gdp_prog_table_sva u_prog_table_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pstrb      (i_pstrb),
    .i_pready     (o_pready),
    .i_pslverr    (o_pslverr),
    .i_rb_prog    (rb_prog),
    .i_active_bank(active_bank),
    .i_fire       (phv_fire),
    .i_prog       (prog),
    .i_entry_bank0(u_prog_table.u_array.g_model.mem_r[{1'b0, i_phv_prog}][gdp_pkg::PROG_BITS-1:0]),
    .i_entry_bank1(u_prog_table.u_array.g_model.mem_r[{1'b1, i_phv_prog}][gdp_pkg::PROG_BITS-1:0]),
    .i_pkt_read   (u_prog_table.pkt_read_r),
    .i_capture    (u_prog_table.capture_r),
    .i_read_word  (u_prog_table.u_array.g_model.rdata_r)
);
