// ASAP7 fakeregfile_128x64 lint stub

(* blackbox *)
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

  // Blackbox output, the macro is placed from its LEF and Liberty
  /* verilator lint_off UNDRIVEN */
  output [63:0] rdata_out;
  /* verilator lint_on UNDRIVEN */
  // Blackbox inputs have no load in the stub
  /* verilator lint_off UNUSEDSIGNAL */
  input [6:0] raddr_in;
  input ren_in;
  input [63:0] wdata_in;
  input [6:0] waddr_in;
  input wen_in;
  input [63:0] wmask_in;
  input rclk;
  input wclk;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
