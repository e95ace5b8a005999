// ICGx1_ASAP7_75t_R simulation model

`timescale 1ns / 1ps

module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);

  output GCLK;
  input ENA;
  input SE;
  input CLK;

  reg enable_latch;

  // Hold the enable through the high phase of the clock
  always @(CLK or ENA or SE) begin
    if (CLK === 1'b0) begin
      enable_latch <= ENA | SE;
    end else if (CLK !== 1'b1) begin
      enable_latch <= 1'bx;
    end
  end

  assign GCLK = CLK & enable_latch;

endmodule
