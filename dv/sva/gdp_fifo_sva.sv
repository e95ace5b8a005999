// FIFO concurrent assertions

module gdp_fifo_sva #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic               i_pop,
    input logic [  WIDTH-1:0] i_data_out,
    input logic               i_empty,
    input logic               i_full,
    input logic [LEVEL_W-1:0] i_level,

    // Internals named by the induction lemmas
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ADDR_W-1:0] i_rd_addr,
    input logic [ WIDTH-1:0] i_mem    [DEPTH]
);

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [LEVEL_W-1:0] o_count;
  logic               o_watching;
  logic [  WIDTH-1:0] o_watch_data;
  logic [LEVEL_W-1:0] o_ahead;
  logic [ ADDR_W-1:0] o_tail_addr;
  logic [ ADDR_W-1:0] o_watch_addr;

  // Watch the next entry pushed whenever none is watched
  gdp_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .*,
      .i_pick(1'b1)
  );

  // Check the properties
  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_level == o_count);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (o_count == '0));
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (o_count == FULL_LEVEL));
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && o_watching && o_ahead == '0 |-> i_data_out == o_watch_data);

  // Check the induction lemmas
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= FULL_LEVEL);
  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_watching |-> o_ahead < o_count);
  a_write_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_addr == o_tail_addr);
  a_watch_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_watching |-> i_mem[o_watch_addr] == o_watch_data);

endmodule

bind gdp_fifo gdp_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .*,
    .i_data_out(o_data),
    .i_empty   (o_empty),
    .i_full    (o_full),
    .i_level   (o_level),
    .i_wr_addr (wr_addr_r),
    .i_rd_addr (rd_addr_r),
    .i_mem     (mem_r)
);
