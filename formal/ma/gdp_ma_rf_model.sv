// Array model for the stateful ALU proof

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

  logic [ADDR_W-1:0] track_index;
  logic [ WIDTH-1:0] other_data;
  logic [ WIDTH-1:0] word_r;
  logic [ WIDTH-1:0] rdata_r;

  // Keep only the word the harness tracks. Every other read, and the output after a cycle
  // without a read, returns free data from the harness, so any use of stale data shows. The
  // index and the data are taken from the harness by name because the unit fixes the ports.
  assign track_index = gdp_ma_salu_formal.i_track[ADDR_W-1:0];
  assign other_data  = WIDTH'(gdp_ma_salu_formal.i_other_data);

  always_ff @(posedge i_clk) begin
    if (i_wen && (i_waddr == track_index)) begin
      word_r <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ren && (i_raddr == track_index)) begin
      rdata_r <= word_r;
    end else begin
      rdata_r <= other_data;
    end
  end

  assign o_rdata = rdata_r;

  // Check the port rule of the macro
  always_ff @(posedge i_clk) begin
    if (gdp_ma_salu_formal.checking) begin
      a_no_collision : assert (!(i_ren && i_wen && (i_raddr == i_waddr)));
    end
  end

endmodule
