// Joined parser and deparser testbench

module tb_joined;
  import joined_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  gdp_if bus (.clk(clk));
  joined_if jif (.clk(clk));

  assign jif.rst_n = bus.rst_n;

  gdp_parser_top parser (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_test_enable(1'b0),
      .i_s_tvalid   (jif.s_tvalid),
      .o_s_tready   (jif.s_tready),
      .i_s_tdata    (jif.s_tdata),
      .i_s_tkeep    (jif.s_tkeep),
      .i_s_tlast    (jif.s_tlast),
      .i_s_tuser    (jif.s_tuser),
      .o_m_tvalid   (jif.m_tvalid),
      .i_m_tready   (jif.m_tready),
      .o_m_tdata    (jif.m_tdata),
      .o_m_tkeep    (jif.m_tkeep),
      .o_m_tlast    (jif.m_tlast),
      .o_m_tuser    (jif.m_tuser),
      .o_phv_valid  (jif.phv_valid),
      .i_phv_ready  (jif.phv_ready),
      .o_phv_data   (jif.phv_data),
      .o_phv_bitmap (jif.phv_bitmap),
      .o_phv_prog   (jif.phv_prog),
      .o_phv_offset (jif.phv_offset),
      .o_phv_l4_csum(jif.phv_l4_csum),
      .o_phv_l4_sum (jif.phv_l4_sum),
      .o_phv_error  (jif.phv_error),
      .o_phv_cause  (jif.phv_cause),
      .i_psel       (jif.psel),
      .i_penable    (jif.penable),
      .i_pwrite     (jif.pwrite),
      .i_paddr      (jif.paddr),
      .i_pwdata     (jif.pwdata),
      .i_pstrb      (jif.pstrb),
      .i_pprot      (jif.pprot),
      .o_prdata     (jif.prdata),
      .o_pready     (jif.pready),
      .o_pslverr    (jif.pslverr)
  );

  gdp_top deparser (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_test_enable(1'b0),
      .i_phv_valid  (bus.phv_valid),
      .o_phv_ready  (bus.phv_ready),
      .i_phv_data   (bus.phv_data),
      .i_phv_bitmap (bus.phv_bitmap),
      .i_phv_prog   (bus.phv_prog),
      .i_phv_offset (bus.phv_offset),
      .i_phv_l4_csum(bus.phv_l4_csum),
      .i_phv_l4_sum (bus.phv_l4_sum),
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

  initial begin
    static joined_bench bench = new(jif, bus);
    bench.run();
  end
endmodule
