// ASAP7 fakeregfile_32x46 lint stub

(* blackbox *)
module fakeregfile_32x46 (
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
  output [45:0] rdata_out;
  /* verilator lint_on UNDRIVEN */
  // Blackbox inputs have no load in the stub
  /* verilator lint_off UNUSEDSIGNAL */
  input [4:0] raddr_in;
  input ren_in;
  input [45:0] wdata_in;
  input [4:0] waddr_in;
  input wen_in;
  input [45:0] wmask_in;
  input rclk;
  input wclk;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
