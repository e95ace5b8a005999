// Register FIFO

module gdp_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [LEVEL_W-1:0] o_level
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [  WIDTH-1:0] mem_r       [DEPTH];
  logic [ ADDR_W-1:0] wr_addr_r;
  logic [ ADDR_W-1:0] wr_addr_nxt;
  logic [ ADDR_W-1:0] rd_addr_r;
  logic [ ADDR_W-1:0] rd_addr_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic               empty_r;
  logic               full_r;

  // Step the addresses and the fill level
  always_comb begin
    wr_addr_nxt = wr_addr_r;
    rd_addr_nxt = rd_addr_r;
    level_nxt   = level_r;
    if (i_push) begin
      wr_addr_nxt = (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      level_nxt   = level_nxt + 1'b1;
    end
    if (i_pop) begin
      rd_addr_nxt = (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      level_nxt   = level_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      level_r   <= '0;
      empty_r   <= 1'b1;
      full_r    <= 1'b0;
    end else begin
      wr_addr_r <= wr_addr_nxt;
      rd_addr_r <= rd_addr_nxt;
      level_r   <= level_nxt;
      empty_r   <= (level_nxt == '0);
      full_r    <= (level_nxt == FULL_LEVEL);
    end
  end

  // Store the entries
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_addr_r] <= i_data;
    end
  end

  assign o_data  = mem_r[rd_addr_r];
  assign o_empty = empty_r;
  assign o_full  = full_r;
  assign o_level = level_r;

  // Assertions
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full_r;
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty_r;
  endproperty

  property p_flags_match_level;
    @(posedge i_clk) disable iff (!i_rst_n)
      (empty_r == (level_r == '0)) && (full_r == (level_r == FULL_LEVEL));
  endproperty

  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_flags_match_level :
  assert property (p_flags_match_level);
`endif

endmodule
