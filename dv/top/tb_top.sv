// Top-level testbench

module tb_top;
  import gdp_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  gdp_if bus (.clk(clk));

  gdp_top dut (
    .i_clk         (clk),
    .i_rst_n       (bus.rst_n),
    .i_test_enable (1'b0),
    .i_phv_valid   (bus.phv_valid),
    .o_phv_ready   (bus.phv_ready),
    .i_phv_data    (bus.phv_data),
    .i_phv_bitmap  (bus.phv_bitmap),
    .i_phv_prog    (bus.phv_prog),
    .i_phv_offset  (bus.phv_offset),
    .i_phv_l4_csum (bus.phv_l4_csum),
    .i_phv_l4_sum  (bus.phv_l4_sum),
    .i_s_tvalid    (bus.s_tvalid),
    .o_s_tready    (bus.s_tready),
    .i_s_tdata     (bus.s_tdata),
    .i_s_tkeep     (bus.s_tkeep),
    .i_s_tlast     (bus.s_tlast),
    .i_s_tuser     (bus.s_tuser),
    .o_m_tvalid    (bus.m_tvalid),
    .i_m_tready    (bus.m_tready),
    .o_m_tdata     (bus.m_tdata),
    .o_m_tkeep     (bus.m_tkeep),
    .o_m_tlast     (bus.m_tlast),
    .o_m_tuser     (bus.m_tuser),
    .i_psel        (bus.psel),
    .i_penable     (bus.penable),
    .i_pwrite      (bus.pwrite),
    .i_paddr       (bus.paddr),
    .i_pwdata      (bus.pwdata),
    .i_pstrb       (bus.pstrb),
    .i_pprot       (bus.pprot),
    .o_prdata      (bus.prdata),
    .o_pready      (bus.pready),
    .o_pslverr     (bus.pslverr)
  );

  initial begin
    static gdp_bench bench = new(bus);
    bench.run();
  end
endmodule
