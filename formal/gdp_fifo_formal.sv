// FIFO proof harness

module gdp_fifo_formal #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_pick
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic               started_r = 1'b0;
  logic [  WIDTH-1:0] data;
  logic               empty;
  logic               full;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] count;
  logic               watching;
  logic [  WIDTH-1:0] watch_data;
  logic [LEVEL_W-1:0] ahead;
  logic [ ADDR_W-1:0] tail_addr;
  logic [ ADDR_W-1:0] watch_addr;

  gdp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_full (full),
      .o_level(level)
  );

  gdp_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_data      (i_data),
      .i_pop       (i_pop),
      .i_pick      (i_pick),
      .i_rd_addr   (u_dut.rd_addr_r),
      .o_count     (count),
      .o_watching  (watching),
      .o_watch_data(watch_data),
      .o_ahead     (ahead),
      .o_tail_addr (tail_addr),
      .o_watch_addr(watch_addr)
  );

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start in reset, then keep to the FIFO's own rules
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_no_overflow : assume (!(i_push && count == FULL_LEVEL));
      m_no_underflow : assume (!(i_pop && count == '0));
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_level : assert (level == count);
      a_empty : assert (empty == (count == '0));
      a_full : assert (full == (count == FULL_LEVEL));
      a_order : assert (!(i_pop && watching && ahead == '0) || data == watch_data);
    end
  end

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_count_range : assert (count <= FULL_LEVEL);
      a_ahead_range : assert (!watching || ahead < count);
      a_write_addr : assert (u_dut.wr_addr_r == tail_addr);
      a_watch_entry : assert (!watching || u_dut.mem_r[watch_addr] == watch_data);
    end
  end

  // Reach a full FIFO and the watched entry leaving it
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_full : cover (full && i_push == 1'b0 && i_pop);
      c_watched_out : cover (i_pop && watching && ahead == '0 && count == FULL_LEVEL);
    end
  end

endmodule
