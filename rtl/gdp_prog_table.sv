// Emit program table

module gdp_prog_table
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packet read
    input  logic                     i_rd_en,
    input  logic  [TABLE_ADDR_W-1:0] i_rd_addr,
    output prog_t                    o_prog,

    // Readback read
    input  logic                     i_rb_en,
    input  logic  [TABLE_ADDR_W-1:0] i_rb_addr,
    output prog_t                    o_rb_prog,

    // Commit write
    input logic                     i_wr_en,
    input logic  [TABLE_ADDR_W-1:0] i_wr_addr,
    input prog_t                    i_wr_prog
);

  logic                     read_en;
  logic  [TABLE_ADDR_W-1:0] read_addr;
  logic  [     TABLE_W-1:0] write_word;
  // Pad bits above the program word are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     TABLE_W-1:0] read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  prog_t                    array_prog;
  logic                     pkt_read_r;
  prog_t                    capture_r;

  // Share the read port, readback selects because it comes from a register
  assign read_en = i_rd_en | i_rb_en;
  assign read_addr = i_rb_en ? i_rb_addr : i_rd_addr;
  assign write_word = TABLE_W'(i_wr_prog);

  gdp_rf_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_W)
  ) u_array (
      .i_clk  (i_clk),
      .i_ren  (read_en),
      .i_raddr(read_addr),
      .o_rdata(read_word),
      .i_wen  (i_wr_en),
      .i_waddr(i_wr_addr),
      .i_wdata(write_word)
  );

  assign array_prog = read_word[PROG_BITS-1:0];

  // Mark the cycle after a packet read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_read_r <= 1'b0;
    end else begin
      pkt_read_r <= i_rd_en;
    end
  end

  // Capture the packet's program. A readback never loads it, so the packet
  // waiting in stage 1 keeps its word across a readback.
  always_ff @(posedge i_clk) begin
    if (pkt_read_r) begin
      capture_r <= array_prog;
    end
  end

  assign o_prog = pkt_read_r ? array_prog : capture_r;
  assign o_rb_prog = array_prog;

  // Assertions
`ifndef SYNTHESIS
  property p_one_read;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_rd_en && i_rb_en);
  endproperty

  a_one_read :
  assert property (p_one_read);
`endif

endmodule
