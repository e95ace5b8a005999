// ASAP7 ICGx1_ASAP7_75t_R lint stub

(* blackbox *)
module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);

  // Blackbox output, the cell comes from the Liberty file
  /* verilator lint_off UNDRIVEN */
  output GCLK;
  /* verilator lint_on UNDRIVEN */
  // Blackbox inputs have no load in the stub
  /* verilator lint_off UNUSEDSIGNAL */
  input ENA;
  input SE;
  input CLK;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
