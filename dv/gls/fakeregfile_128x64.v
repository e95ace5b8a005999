// fakeregfile_128x64 simulation model

`timescale 1ns / 1ps

module fakeregfile_128x64 (
    rdata_out,
    raddr_in,
    ren_in,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    rclk,
    wclk
);

  output reg [63:0] rdata_out;
  input [6:0] raddr_in;
  input ren_in;
  input [63:0] wdata_in;
  input [6:0] waddr_in;
  input wen_in;
  input [63:0] wmask_in;
  input rclk;
  input wclk;

  reg [63:0] mem[0:127];
  integer row;

  // Write the masked bits at the write clock edge
  // An unknown enable or address spoils every row it could reach, so X is never hidden.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 128; row = row + 1) begin
        if (^waddr_in === 1'bx || waddr_in == row) begin
          mem[row] <= 64'bx;
        end
      end
    end
  end

  // Read at the read clock edge
  // The Liberty file times rdata_out from the rising edge of rclk, so the read is registered.
  // The output goes unknown after an edge without a read, because the RAM wrapper takes it
  // as undefined there, and on a read of the row being written.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= (wen_in !== 1'b0 && waddr_in === raddr_in) ? 64'bx : mem[raddr_in];
    end else begin
      rdata_out <= 64'bx;
    end
  end

endmodule
