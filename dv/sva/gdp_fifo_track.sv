// FIFO observer

module gdp_fifo_track #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_pick,

    // Read address of the FIFO
    input logic [ADDR_W-1:0] i_rd_addr,

    output logic [LEVEL_W-1:0] o_count,
    output logic               o_watching,
    output logic [  WIDTH-1:0] o_watch_data,
    output logic [LEVEL_W-1:0] o_ahead,
    output logic [ ADDR_W-1:0] o_tail_addr,
    output logic [ ADDR_W-1:0] o_watch_addr
);

  logic [LEVEL_W-1:0] count_r;
  logic               watching_r;
  logic [  WIDTH-1:0] watch_data_r;
  logic [LEVEL_W-1:0] ahead_r;
  logic [LEVEL_W-1:0] count_after_pop;

  // Count the entries from the handshakes alone
  assign count_after_pop = count_r - LEVEL_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_after_pop + LEVEL_W'(i_push);
    end
  end

  // Follow one picked entry and the entries ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      ahead_r    <= '0;
    end else if (watching_r) begin
      if (i_pop) begin
        watching_r <= (ahead_r != '0);
        ahead_r    <= ahead_r - 1'b1;
      end
    end else if (i_push && i_pick) begin
      watching_r <= 1'b1;
      ahead_r    <= count_after_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watching_r && i_push && i_pick) begin
      watch_data_r <= i_data;
    end
  end

  // Locate the tail and the watched entry from the read address
  assign o_tail_addr  = ADDR_W'((i_rd_addr + count_r) % DEPTH);
  assign o_watch_addr = ADDR_W'((i_rd_addr + ahead_r) % DEPTH);

  assign o_count      = count_r;
  assign o_watching   = watching_r;
  assign o_watch_data = watch_data_r;
  assign o_ahead      = ahead_r;

endmodule
