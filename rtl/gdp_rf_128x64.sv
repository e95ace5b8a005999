// Register file wrapper on 128x64 tiles, one read and one write port

module gdp_rf_128x64 #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,

    // Read port
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,

    // Write port
    input logic              i_wen,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata
);

  localparam int unsigned TILE_DEPTH = 128;

`ifdef GDP_ASAP7
  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILE_ADDR_W = 7;
  localparam int unsigned NUM_COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned NUM_ROWS = DEPTH / TILE_DEPTH;
  localparam int unsigned ROW_SEL_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
  localparam int unsigned PADDED_W = NUM_COLS * TILE_W;

  // Tile rows by the high address bits, tile columns side by side
  logic [PADDED_W-1:0] wdata_padded;
  // Pad columns of the last tile are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ROWS-1:0][PADDED_W-1:0] rdata_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_SEL_W-1:0] rd_row_r;
  logic [ROW_SEL_W-1:0] rd_row;
  logic [ROW_SEL_W-1:0] wr_row;

  assign wdata_padded = PADDED_W'(i_wdata);

  if (NUM_ROWS > 1) begin : g_rows
    assign rd_row = i_raddr[ADDR_W-1-:ROW_SEL_W];
    assign wr_row = i_waddr[ADDR_W-1-:ROW_SEL_W];
  end else begin : g_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end

  // Remember which tile row answers the read
  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      rd_row_r <= rd_row;
    end
  end

  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
    for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
      fakeregfile_128x64 u_regfile (
          .rdata_out(rdata_row[row][col*TILE_W+:TILE_W]),
          .raddr_in (i_raddr[TILE_ADDR_W-1:0]),
          .ren_in   (i_ren && (rd_row == ROW_SEL_W'(row))),
          .wdata_in (wdata_padded[col*TILE_W+:TILE_W]),
          .waddr_in (i_waddr[TILE_ADDR_W-1:0]),
          .wen_in   (i_wen && (wr_row == ROW_SEL_W'(row))),
          .wmask_in ({TILE_W{1'b1}}),
          .rclk     (i_clk),
          .wclk     (i_clk)
      );
    end
  end

  assign o_rdata = rdata_row[rd_row_r][WIDTH-1:0];

`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write at the edge
  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Register the read. The macro's output is undefined after a cycle without a
  // read, so the model drives X there to expose any use of it.
  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      rdata_r <= mem_r[i_raddr];
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rdata = rdata_r;
`endif

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH % TILE_DEPTH == 0)
    else $fatal(1, "gdp_rf_128x64: DEPTH must be a multiple of %0d", TILE_DEPTH);
  end

  property p_no_read_write_collision;
    @(posedge i_clk) !(i_ren && i_wen && (i_raddr == i_waddr));
  endproperty

  a_no_read_write_collision :
  assert property (p_no_read_write_collision);
`endif

endmodule
