// Register file wrapper, one read and one write port

module gdp_rf_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 46,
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

  localparam int unsigned TILE_W = 46;
  localparam int unsigned TILE_DEPTH = 32;
  localparam int unsigned NUM_TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned PADDED_W = NUM_TILES * TILE_W;
  localparam int unsigned MAX_FLOP_BITS = 4096;

  // Map to macros only in the ASAP7 build
`ifdef GDP_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif

  localparam bit USE_MACRO = ASAP7 && (DEPTH == TILE_DEPTH) && (DEPTH * WIDTH > MAX_FLOP_BITS);

  if (USE_MACRO) begin : g_macro
    logic [PADDED_W-1:0] wdata_padded;
    // Pad columns of the last tile are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_padded = PADDED_W'(i_wdata);

    // Place the tiles side by side
    for (genvar tile = 0; tile < NUM_TILES; tile++) begin : g_tile
      fakeregfile_32x46 u_regfile (
          .rdata_out(rdata_padded[tile*TILE_W+:TILE_W]),
          .raddr_in (i_raddr),
          .ren_in   (i_ren),
          .wdata_in (wdata_padded[tile*TILE_W+:TILE_W]),
          .waddr_in (i_waddr),
          .wen_in   (i_wen),
          .wmask_in ({TILE_W{1'b1}}),
          .rclk     (i_clk),
          .wclk     (i_clk)
      );
    end

    assign o_rdata = rdata_padded[WIDTH-1:0];

  end else begin : g_model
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
  end

  // Assertions
`ifndef SYNTHESIS
  property p_no_read_write_collision;
    @(posedge i_clk) !(i_ren && i_wen && (i_raddr == i_waddr));
  endproperty

  a_no_read_write_collision :
  assert property (p_no_read_write_collision);
`endif

endmodule
