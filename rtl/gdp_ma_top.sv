// Gerlach-DPRS match-action stage top level

module gdp_ma_top
  import gdp_pkg::PHV_W;
  import gdp_pkg::NUM_INSTANCES;
  import gdp_pkg::PROG_IDX_W;
  import gdp_pkg::OFFSET_W;
  import gdp_pkg::CSUM_W;
  import gdp_pkg::APB_ADDR_W;
  import gdp_pkg::APB_DATA_W;
  import gdp_pkg::NUM_BANKS;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV input
    input  logic                     i_phv_valid,
    output logic                     o_phv_ready,
    input  logic [        PHV_W-1:0] i_phv_data,
    input  logic [NUM_INSTANCES-1:0] i_phv_bitmap,
    input  logic [   PROG_IDX_W-1:0] i_phv_prog,
    input  logic [     OFFSET_W-1:0] i_phv_offset,
    input  logic [       CSUM_W-1:0] i_phv_l4_csum,
    input  logic [       CSUM_W-1:0] i_phv_l4_sum,
    input  logic                     i_phv_error,

    // PHV output
    output logic                     o_phv_valid,
    input  logic                     i_phv_ready,
    output logic [        PHV_W-1:0] o_phv_data,
    output logic [NUM_INSTANCES-1:0] o_phv_bitmap,
    output logic [   PROG_IDX_W-1:0] o_phv_prog,
    output logic [     OFFSET_W-1:0] o_phv_offset,
    output logic [       CSUM_W-1:0] o_phv_l4_csum,
    output logic [       CSUM_W-1:0] o_phv_l4_sum,
    output logic                     o_phv_error,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // Register file outputs
  logic                                              enable;
  logic                                              active_bank;
  ma_cfg_t      [    NUM_BANKS-1:0]                  cfg;
  logic                                              clear;
  logic                                              clearing;

  // Action table access
  logic                                              act_commit;
  logic         [ACTION_ADDR_W-1:0]                  act_addr;
  action_word_t                                      act_word;
  logic                                              act_valid;
  logic                                              act_read_req;
  logic                                              act_read_done;
  action_word_t                                      act_rd_word;
  logic                                              act_rd_valid;

  // Row access
  logic                                              row_req;
  logic                                              row_readback;
  logic                                              row_way;
  logic         [    ROW_IDX_W-1:0]                  row_index;
  row_t                                              row_entry;
  logic         [    NUM_BANKS-1:0]                  row_valid;
  logic                                              row_done;
  row_t                                              row_rd_entry;
  logic         [    NUM_BANKS-1:0]                  row_rd_valid;

  // Register access
  logic                                              ra_busy;
  ra_req_t                                           ra_req;
  logic                                              ra_done;
  logic         [       WORD_W-1:0]                  ra_rdata;

  // Pipeline control and status
  logic                                              advance;
  slot_t        [       LAST_CYC:0]                  slot;
  logic                                              ingress_busy;
  logic         [    NUM_BANKS-1:0]                  bank_busy;
  logic                                              out_busy;

  // PHV copies
  logic         [        PHV_W-1:0]                  key_phv;
  logic         [        PHV_W-1:0]                  sel_phv;
  logic         [        PHV_W-1:0]                  carry_phv;
  ma_meta_t                                          carry_meta;

  // Key and match results
  logic         [        KEY_W-1:0]                  match_key;
  logic         [     NUM_WAYS-1:0][  ROW_IDX_W-1:0] row_hash;
  logic         [   NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] reg_hash;
  logic         [ ACTION_IDX_W-1:0]                  action;
  logic         [       DATA_W-1:0]                  action_data;

  // Stateful instructions and outputs
  salu_instr_t  [   NUM_ARRAYS-1:0]                  instr;
  logic                                              instr_apply;
  logic         [   NUM_ARRAYS-1:0][     HALF_W-1:0] salu_out;

  // Modified PHV
  logic                                              out_valid;
  logic         [        PHV_W-1:0]                  out_phv;
  ma_meta_t                                          out_meta;

  // Events
  logic                                              ev_phv_in;
  logic                                              ev_bypass;
  logic                                              ev_input_error;
  logic                                              ev_hit;
  logic                                              ev_miss;
  logic                                              ev_dup_hit;
  logic                                              ev_no_action;

  // Register file
  gdp_ma_apb_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_enable        (enable),
      .o_active_bank   (active_bank),
      .o_cfg           (cfg),
      .o_clear         (clear),
      .i_clearing      (clearing),
      .o_act_commit    (act_commit),
      .o_act_addr      (act_addr),
      .o_act_word      (act_word),
      .o_act_valid     (act_valid),
      .o_act_read_req  (act_read_req),
      .i_act_read_done (act_read_done),
      .i_act_rd_word   (act_rd_word),
      .i_act_rd_valid  (act_rd_valid),
      .o_row_req       (row_req),
      .o_row_readback  (row_readback),
      .o_row_way       (row_way),
      .o_row_index     (row_index),
      .o_row_entry     (row_entry),
      .o_row_valid     (row_valid),
      .i_row_done      (row_done),
      .i_row_rd_entry  (row_rd_entry),
      .i_row_rd_valid  (row_rd_valid),
      .o_ra_busy       (ra_busy),
      .o_ra_req        (ra_req),
      .i_ra_done       (ra_done),
      .i_ra_rdata      (ra_rdata),
      .i_ingress_busy  (ingress_busy),
      .i_bank_busy     (bank_busy),
      .i_out_busy      (out_busy),
      .i_ev_phv_in     (ev_phv_in),
      .i_ev_bypass     (ev_bypass),
      .i_ev_input_error(ev_input_error),
      .i_ev_hit        (ev_hit),
      .i_ev_miss       (ev_miss),
      .i_ev_dup_hit    (ev_dup_hit),
      .i_ev_no_action  (ev_no_action)
  );

  // Input skid, admission, gateway and PHV copies
  gdp_ma_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_enable   (i_test_enable),
      .i_phv_valid     (i_phv_valid),
      .o_phv_ready     (o_phv_ready),
      .i_phv_data      (i_phv_data),
      .i_phv_bitmap    (i_phv_bitmap),
      .i_phv_prog      (i_phv_prog),
      .i_phv_offset    (i_phv_offset),
      .i_phv_l4_csum   (i_phv_l4_csum),
      .i_phv_l4_sum    (i_phv_l4_sum),
      .i_phv_error     (i_phv_error),
      .i_advance       (advance),
      .i_enable        (enable),
      .i_active_bank   (active_bank),
      .i_cfg           (cfg),
      .i_clearing      (clearing),
      .i_ra_busy       (ra_busy),
      .i_ra_write      (ra_req.write),
      .o_slot          (slot),
      .o_key_phv       (key_phv),
      .o_sel_phv       (sel_phv),
      .o_carry_phv     (carry_phv),
      .o_carry_meta    (carry_meta),
      .o_busy          (ingress_busy),
      .o_bank_busy     (bank_busy),
      .o_ev_phv_in     (ev_phv_in),
      .o_ev_bypass     (ev_bypass),
      .o_ev_input_error(ev_input_error)
  );

  // Key words, masks and hashes
  gdp_ma_key u_key (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_advance    (advance),
      .i_slot       (slot),
      .i_phv        (key_phv),
      .i_cfg        (cfg),
      .o_match_key  (match_key),
      .o_row_hash   (row_hash),
      .o_reg_hash   (reg_hash)
  );

  // Exact-match ways
  gdp_ma_match u_match (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_enable (i_test_enable),
      .i_advance     (advance),
      .i_slot        (slot),
      .i_cfg         (cfg),
      .i_match_key   (match_key),
      .i_row_hash    (row_hash),
      .i_row_req     (row_req),
      .i_row_readback(row_readback),
      .i_row_way     (row_way),
      .i_row_index   (row_index),
      .i_row_entry   (row_entry),
      .i_row_valid   (row_valid),
      .o_row_done    (row_done),
      .o_row_rd_entry(row_rd_entry),
      .o_row_rd_valid(row_rd_valid),
      .o_action      (action),
      .o_action_data (action_data),
      .o_ev_hit      (ev_hit),
      .o_ev_miss     (ev_miss),
      .o_ev_dup_hit  (ev_dup_hit)
  );

  // Stateful ALUs and register arrays
  gdp_ma_salu u_salu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_advance    (advance),
      .i_slot       (slot),
      .i_reg_hash   (reg_hash),
      .i_action_data(action_data),
      .i_instr      (instr),
      .i_instr_apply(instr_apply),
      .i_sel_phv    (sel_phv),
      .i_ra_req     (ra_req),
      .o_ra_done    (ra_done),
      .o_ra_rdata   (ra_rdata),
      .i_clear      (clear),
      .o_clearing   (clearing),
      .o_salu_out   (salu_out)
  );

  // Action table, ALU operations and metadata
  gdp_ma_action u_action (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_enable  (i_test_enable),
      .i_advance      (advance),
      .i_slot         (slot),
      .i_action       (action),
      .i_action_data  (action_data),
      .i_act_commit   (act_commit),
      .i_act_addr     (act_addr),
      .i_act_word     (act_word),
      .i_act_valid    (act_valid),
      .i_act_read_req (act_read_req),
      .o_act_read_done(act_read_done),
      .o_act_rd_word  (act_rd_word),
      .o_act_rd_valid (act_rd_valid),
      .i_sel_phv      (sel_phv),
      .i_carry_phv    (carry_phv),
      .i_carry_meta   (carry_meta),
      .i_salu_out     (salu_out),
      .o_instr        (instr),
      .o_instr_apply  (instr_apply),
      .o_out_valid    (out_valid),
      .o_out_phv      (out_phv),
      .o_out_meta     (out_meta),
      .o_ev_no_action (ev_no_action)
  );

  // Output buffer
  gdp_ma_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_valid      (out_valid),
      .i_phv        (out_phv),
      .i_meta       (out_meta),
      .o_advance    (advance),
      .o_busy       (out_busy),
      .o_phv_valid  (o_phv_valid),
      .i_phv_ready  (i_phv_ready),
      .o_phv_data   (o_phv_data),
      .o_phv_bitmap (o_phv_bitmap),
      .o_phv_prog   (o_phv_prog),
      .o_phv_offset (o_phv_offset),
      .o_phv_l4_csum(o_phv_l4_csum),
      .o_phv_l4_sum (o_phv_l4_sum),
      .o_phv_error  (o_phv_error)
  );

endmodule
