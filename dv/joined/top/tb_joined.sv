// Joined parser, match-action stage and deparser testbench

module tb_joined;
  import joined_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  gdp_if dp_bus (.clk(clk));
  prs_if bus (.clk(clk));
  joined_if link (.clk(clk));

  assign bus.rst_n = dp_bus.rst_n;

  // Route the PHV links through the stage or the model
  logic [1791:0] dp_phv_data;
  logic [  31:0] dp_phv_bitmap;
  logic [   3:0] dp_phv_prog;
  logic [   7:0] dp_phv_offset;
  logic [  15:0] dp_phv_l4_csum;
  logic [  15:0] dp_phv_l4_sum;

  assign link.in_valid = link.stage_path && bus.phv_valid === 1'b1 && !link.in_hold;
  assign link.prs_ready = link.stage_path ? link.in_ready && !link.in_hold : bus.phv_ready;
  assign link.out_ready = link.stage_path && dp_bus.phv_ready === 1'b1 && !link.out_hold;
  assign link.dp_valid = link.stage_path ? link.out_valid && !link.out_hold : dp_bus.phv_valid;
  assign link.dp_ready = dp_bus.phv_ready;
  assign dp_phv_data = link.stage_path ? link.out_data : dp_bus.phv_data;
  assign dp_phv_bitmap = link.stage_path ? link.out_bitmap : dp_bus.phv_bitmap;
  assign dp_phv_prog = link.stage_path ? link.out_prog : dp_bus.phv_prog;
  assign dp_phv_offset = link.stage_path ? link.out_offset : dp_bus.phv_offset;
  assign dp_phv_l4_csum = link.stage_path ? link.out_l4_csum : dp_bus.phv_l4_csum;
  assign dp_phv_l4_sum = link.stage_path ? link.out_l4_sum : dp_bus.phv_l4_sum;
  assign link.dp_word = {
    dp_phv_data, dp_phv_bitmap, dp_phv_prog, dp_phv_offset, dp_phv_l4_csum, dp_phv_l4_sum
  };

  gdp_parser_top parser (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_test_enable(1'b0),
      .i_s_tvalid   (bus.s_tvalid),
      .o_s_tready   (bus.s_tready),
      .i_s_tdata    (bus.s_tdata),
      .i_s_tkeep    (bus.s_tkeep),
      .i_s_tlast    (bus.s_tlast),
      .i_s_tuser    (bus.s_tuser),
      .o_m_tvalid   (bus.m_tvalid),
      .i_m_tready   (bus.m_tready),
      .o_m_tdata    (bus.m_tdata),
      .o_m_tkeep    (bus.m_tkeep),
      .o_m_tlast    (bus.m_tlast),
      .o_m_tuser    (bus.m_tuser),
      .o_phv_valid  (bus.phv_valid),
      .i_phv_ready  (link.prs_ready),
      .o_phv_data   (bus.phv_data),
      .o_phv_bitmap (bus.phv_bitmap),
      .o_phv_prog   (bus.phv_prog),
      .o_phv_offset (bus.phv_offset),
      .o_phv_l4_csum(bus.phv_l4_csum),
      .o_phv_l4_sum (bus.phv_l4_sum),
      .o_phv_error  (bus.phv_error),
      .o_phv_cause  (bus.phv_cause),
      .i_psel       (bus.psel),
      .i_penable    (bus.penable),
      .i_pwrite     (bus.pwrite),
      .i_paddr      (bus.paddr),
      .i_pwdata     (bus.pwdata),
      .i_pstrb      (bus.pstrb),
      .i_pprot      (bus.pprot),
      .o_prdata     (bus.prdata),
      .o_pready     (bus.pready),
      .o_pslverr    (bus.pslverr)
  );

  gdp_ma_top stage (
      .i_clk        (clk),
      .i_rst_n      (dp_bus.rst_n),
      .i_test_enable(1'b0),
      .i_phv_valid  (link.in_valid),
      .o_phv_ready  (link.in_ready),
      .i_phv_data   (bus.phv_data),
      .i_phv_bitmap (bus.phv_bitmap),
      .i_phv_prog   (bus.phv_prog),
      .i_phv_offset (bus.phv_offset),
      .i_phv_l4_csum(bus.phv_l4_csum),
      .i_phv_l4_sum (bus.phv_l4_sum),
      .i_phv_error  (bus.phv_error),
      .o_phv_valid  (link.out_valid),
      .i_phv_ready  (link.out_ready),
      .o_phv_data   (link.out_data),
      .o_phv_bitmap (link.out_bitmap),
      .o_phv_prog   (link.out_prog),
      .o_phv_offset (link.out_offset),
      .o_phv_l4_csum(link.out_l4_csum),
      .o_phv_l4_sum (link.out_l4_sum),
      .o_phv_error  (link.out_error),
      .i_psel       (link.psel),
      .i_penable    (link.penable),
      .i_pwrite     (link.pwrite),
      .i_paddr      (link.paddr),
      .i_pwdata     (link.pwdata),
      .i_pstrb      (link.pstrb),
      .i_pprot      (link.pprot),
      .o_prdata     (link.prdata),
      .o_pready     (link.pready),
      .o_pslverr    (link.pslverr)
  );

  gdp_top deparser (
      .i_clk        (clk),
      .i_rst_n      (dp_bus.rst_n),
      .i_test_enable(1'b0),
      .i_phv_valid  (link.dp_valid),
      .o_phv_ready  (dp_bus.phv_ready),
      .i_phv_data   (dp_phv_data),
      .i_phv_bitmap (dp_phv_bitmap),
      .i_phv_prog   (dp_phv_prog),
      .i_phv_offset (dp_phv_offset),
      .i_phv_l4_csum(dp_phv_l4_csum),
      .i_phv_l4_sum (dp_phv_l4_sum),
      .i_s_tvalid   (dp_bus.s_tvalid),
      .o_s_tready   (dp_bus.s_tready),
      .i_s_tdata    (dp_bus.s_tdata),
      .i_s_tkeep    (dp_bus.s_tkeep),
      .i_s_tlast    (dp_bus.s_tlast),
      .i_s_tuser    (dp_bus.s_tuser),
      .o_m_tvalid   (dp_bus.m_tvalid),
      .i_m_tready   (dp_bus.m_tready),
      .o_m_tdata    (dp_bus.m_tdata),
      .o_m_tkeep    (dp_bus.m_tkeep),
      .o_m_tlast    (dp_bus.m_tlast),
      .o_m_tuser    (dp_bus.m_tuser),
      .i_psel       (dp_bus.psel),
      .i_penable    (dp_bus.penable),
      .i_pwrite     (dp_bus.pwrite),
      .i_paddr      (dp_bus.paddr),
      .i_pwdata     (dp_bus.pwdata),
      .i_pstrb      (dp_bus.pstrb),
      .i_pprot      (dp_bus.pprot),
      .o_prdata     (dp_bus.prdata),
      .o_pready     (dp_bus.pready),
      .o_pslverr    (dp_bus.pslverr)
  );

  initial begin
    static joined_bench bench = new(bus, dp_bus, link);
    bench.run();
  end
endmodule
