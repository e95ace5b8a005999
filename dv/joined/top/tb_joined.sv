// Joined parser and deparser testbench

module tb_joined;
  import joined_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  gdp_if dp_bus (.clk(clk));
  prs_if bus (.clk(clk));

  assign bus.rst_n = dp_bus.rst_n;

  `include "prs_dut.svh"

gdp_top deparser (
      .i_clk        (clk),
      .i_rst_n      (dp_bus.rst_n),
      .i_test_enable(1'b0),
      .i_phv_valid  (dp_bus.phv_valid),
      .o_phv_ready  (dp_bus.phv_ready),
      .i_phv_data   (dp_bus.phv_data),
      .i_phv_bitmap (dp_bus.phv_bitmap),
      .i_phv_prog   (dp_bus.phv_prog),
      .i_phv_offset (dp_bus.phv_offset),
      .i_phv_l4_csum(dp_bus.phv_l4_csum),
      .i_phv_l4_sum (dp_bus.phv_l4_sum),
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
    static joined_bench bench = new(bus, dp_bus);
    bench.run();
  end
endmodule
