// Clock gate wrapper

module gdp_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_gclk
);

`ifdef GDP_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(o_gclk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .CLK (i_clk)
  );
`else
  logic enable_latch;

  // Hold the enable through the high phase of the clock
  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable | i_test_enable;
    end
  end

  assign o_gclk = i_clk & enable_latch;
`endif

endmodule
