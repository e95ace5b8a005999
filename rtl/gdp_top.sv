// Gerlach-DPRS top level

module gdp_top
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV and metadata
    input  logic                     i_phv_valid,
    output logic                     o_phv_ready,
    input  logic [        PHV_W-1:0] i_phv_data,
    input  logic [NUM_INSTANCES-1:0] i_phv_bitmap,
    input  logic [   PROG_IDX_W-1:0] i_phv_prog,
    input  logic [     OFFSET_W-1:0] i_phv_offset,
    input  logic [       CSUM_W-1:0] i_phv_l4_csum,
    input  logic [       CSUM_W-1:0] i_phv_l4_sum,

    // Payload stream
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    BEAT_W-1:0] i_s_tdata,
    input  logic [BEAT_BYTES-1:0] i_s_tkeep,
    input  logic                  i_s_tlast,
    input  logic                  i_s_tuser,

    // Output stream
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [BEAT_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic                  o_m_tuser,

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
  logic                                           enable;
  logic         [   MAX_LEN_W-1:0]                max_len;
  logic                                           active_bank;
  logic         [   NUM_BANKS-1:0][NUM_PROGS-1:0] prog_valid;
  logic                                           rb_hold;
  logic                                           rb_en;
  logic         [TABLE_ADDR_W-1:0]                rb_addr;
  prog_t                                          rb_prog;
  logic                                           wr_en;
  logic         [TABLE_ADDR_W-1:0]                wr_addr;
  prog_t                                          wr_prog;

  // Packet pipeline
  logic                                           advance;
  logic                                           phv_fire;
  logic                                           offset_full;
  meta_t                                          phv_meta;
  logic         [       PHV_W-1:0]                phv_p1;
  logic         [       PHV_W-1:0]                phv_p2;
  meta_t                                          meta_p1;
  logic                                           prog_ok_p1;
  prog_t                                          prog;

  // Unit results
  logic         [   NUM_SLOTS-1:0]                emitted_p2;
  logic signed  [    GROWTH_W-1:0]                growth_ip4a_p4;
  logic signed  [    GROWTH_W-1:0]                growth_ip4b_p4;
  logic signed  [    GROWTH_W-1:0]                growth_udp_p4;
  hdr_map_t                                       head_map;
  logic                                           head_hdr_over;
  patch_t       [ NUM_PATCHES-1:0]                patch_p6;
  logic                                           udp_zero_p6;
  logic                                           len_wrap_p6;
  logic                                           head_valid;
  logic         [       PHV_W-1:0]                head_phv;
  pkt_ctrl_t                                      head_ctrl;
  logic                                           head_take;

  // Beat pipeline
  logic                                           hdr_valid;
  hdr_beat_t                                      hdr_beat;
  logic                                           hdr_ready;
  logic                                           out_valid;
  out_beat_t                                      out_beat;
  logic                                           out_ready;
  frame_event_t                                   frame_event;
  logic                                           xbar_idle;
  logic                                           merger_idle;
  logic                                           framer_idle;
  logic                                           block_idle;

  assign phv_meta.bitmap = i_phv_bitmap;
  assign phv_meta.prog = i_phv_prog;
  assign phv_meta.offset = i_phv_offset;
  assign phv_meta.l4_csum = i_phv_l4_csum;
  assign phv_meta.l4_sum = i_phv_l4_sum;

  // PHV and metadata stages
  gdp_pkt_pipe u_pkt_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_enable  (i_test_enable),
      .i_phv_valid    (i_phv_valid),
      .o_phv_ready    (o_phv_ready),
      .i_phv_data     (i_phv_data),
      .i_phv_meta     (phv_meta),
      .o_phv_fire     (phv_fire),
      .i_enable       (enable),
      .i_offset_full  (offset_full),
      .i_rb_hold      (rb_hold),
      .i_active_bank  (active_bank),
      .i_prog_valid   (prog_valid),
      .o_advance      (advance),
      .o_phv_p1       (phv_p1),
      .o_phv_p2       (phv_p2),
      .o_meta_p1      (meta_p1),
      .o_prog_ok_p1   (prog_ok_p1),
      .i_patch        (patch_p6),
      .i_udp_zero     (udp_zero_p6),
      .i_len_wrap     (len_wrap_p6),
      .i_head_hdr_len (head_map.hdr_len),
      .i_head_hdr_over(head_hdr_over),
      .o_head_valid   (head_valid),
      .o_head_phv     (head_phv),
      .o_head_ctrl    (head_ctrl),
      .i_head_take    (head_take),
      .i_xbar_idle    (xbar_idle),
      .i_merger_idle  (merger_idle),
      .i_framer_idle  (framer_idle),
      .o_idle         (block_idle)
  );

  // Register file and program tables
  gdp_apb_regs u_apb_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_enable     (enable),
      .o_max_len    (max_len),
      .o_active_bank(active_bank),
      .o_prog_valid (prog_valid),
      .o_rb_hold    (rb_hold),
      .o_rb_en      (rb_en),
      .o_rb_addr    (rb_addr),
      .i_rb_prog    (rb_prog),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_prog    (wr_prog),
      .i_pkt_in     (phv_fire),
      .i_frame_event(frame_event),
      .i_idle       (block_idle)
  );

  gdp_prog_table u_prog_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (phv_fire),
      .i_rd_addr({active_bank, i_phv_prog}),
      .o_prog   (prog),
      .i_rb_en  (rb_en),
      .i_rb_addr(rb_addr),
      .o_rb_prog(rb_prog),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_prog(wr_prog)
  );

  // Slot decode and prefix sums
  gdp_valid_decoder u_valid_decoder (
      .i_clk        (i_clk),
      .i_test_enable(i_test_enable),
      .i_advance    (advance),
      .i_prog       (prog),
      .i_bitmap     (meta_p1.bitmap),
      .i_prog_ok    (prog_ok_p1),
      .o_emitted_p2 (emitted_p2),
      .o_growth_ip4a(growth_ip4a_p4),
      .o_growth_ip4b(growth_ip4b_p4),
      .o_growth_udp (growth_udp_p4),
      .o_map        (head_map),
      .o_hdr_over   (head_hdr_over)
  );

  // Length and checksum updates
  gdp_field_updater u_field_updater (
      .i_clk        (i_clk),
      .i_test_enable(i_test_enable),
      .i_advance    (advance),
      .i_phv        (phv_p1),
      .i_phv_p2     (phv_p2),
      .i_meta       (meta_p1),
      .i_prog       (prog),
      .i_emitted_p2 (emitted_p2),
      .i_growth_ip4a(growth_ip4a_p4),
      .i_growth_ip4b(growth_ip4b_p4),
      .i_growth_udp (growth_udp_p4),
      .o_patch      (patch_p6),
      .o_udp_zero   (udp_zero_p6),
      .o_len_wrap   (len_wrap_p6)
  );

  // Header beats
  gdp_hdr_xbar u_hdr_xbar (
      .i_clk        (i_clk),
      .i_test_enable(i_test_enable),
      .i_rst_n      (i_rst_n),
      .i_head_valid (head_valid),
      .i_head_phv   (head_phv),
      .i_head_map   (head_map),
      .i_head_ctrl  (head_ctrl),
      .o_head_take  (head_take),
      .o_beat_valid (hdr_valid),
      .o_beat       (hdr_beat),
      .i_beat_ready (hdr_ready),
      .o_idle       (xbar_idle)
  );

  // Header and payload join
  gdp_payload_merger u_payload_merger (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_offset_push(phv_fire),
      .i_offset     (i_phv_offset),
      .o_offset_full(offset_full),
      .i_s_tvalid   (i_s_tvalid),
      .o_s_tready   (o_s_tready),
      .i_s_tdata    (i_s_tdata),
      .i_s_tkeep    (i_s_tkeep),
      .i_s_tlast    (i_s_tlast),
      .i_s_tuser    (i_s_tuser),
      .i_hdr_valid  (hdr_valid),
      .i_hdr        (hdr_beat),
      .o_hdr_ready  (hdr_ready),
      .o_beat_valid (out_valid),
      .o_beat       (out_beat),
      .i_beat_ready (out_ready),
      .o_idle       (merger_idle)
  );

  // Output stream
  gdp_out_framer u_out_framer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_max_len    (max_len),
      .i_beat_valid (out_valid),
      .i_beat       (out_beat),
      .o_beat_ready (out_ready),
      .o_m_tvalid   (o_m_tvalid),
      .i_m_tready   (i_m_tready),
      .o_m_tdata    (o_m_tdata),
      .o_m_tkeep    (o_m_tkeep),
      .o_m_tlast    (o_m_tlast),
      .o_m_tuser    (o_m_tuser),
      .o_event      (frame_event),
      .o_idle       (framer_idle)
  );

  // Assertions
`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
        o_m_tdata
    ) && $stable(
        o_m_tlast
    ) && $stable(
        o_m_tkeep
    ) && $stable(
        o_m_tuser
    );
  endproperty

  property p_rb_excludes_phv_read;
    @(posedge i_clk) disable iff (!i_rst_n) rb_en |-> !phv_fire;
  endproperty

  a_out_stable :
  assert property (p_out_stable);
  a_rb_excludes_phv_read :
  assert property (p_rb_excludes_phv_read);
`endif

endmodule
