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
  logic [  WIDTH-1:0] o_data;
  logic               o_empty;
  logic               o_full;
  logic [LEVEL_W-1:0] o_level;
  logic [LEVEL_W-1:0] o_count;
  logic               o_watching;
  logic [  WIDTH-1:0] o_watch_data;
  logic [LEVEL_W-1:0] o_ahead;
  logic [ ADDR_W-1:0] o_tail_addr;
  logic [ ADDR_W-1:0] o_watch_addr;

  gdp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .*
  );

  gdp_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .*,
      .i_rd_addr(u_dut.rd_addr_r)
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
      m_no_overflow : assume (!(i_push && o_count == FULL_LEVEL));
      m_no_underflow : assume (!(i_pop && o_count == '0));
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_level : assert (o_level == o_count);
      a_empty : assert (o_empty == (o_count == '0));
      a_full : assert (o_full == (o_count == FULL_LEVEL));
      a_order : assert (!(i_pop && o_watching && o_ahead == '0) || o_data == o_watch_data);
    end
  end

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_count_range : assert (o_count <= FULL_LEVEL);
      a_ahead_range : assert (!o_watching || o_ahead < o_count);
      a_write_addr : assert (u_dut.wr_addr_r == o_tail_addr);
      a_watch_entry : assert (!o_watching || u_dut.mem_r[o_watch_addr] == o_watch_data);
    end
  end

  // Reach a full FIFO and the watched entry leaving it
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_full : cover (o_full && i_push == 1'b0 && i_pop);
      c_watched_out : cover (i_pop && o_watching && o_ahead == '0 && o_count == FULL_LEVEL);
    end
  end

endmodule
