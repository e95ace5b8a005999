// Clock gate testbench

module tb_clock_gate;

  localparam int unsigned CYCLES_PER_CASE = 8;

  logic clk = 1'b0;
  logic enable;
  logic test_enable;
  logic gclk;
  int   gated_edges;
  int   num_passed;
  int   num_failed;

  always #5 clk = ~clk;

  gdp_clock_gate dut (
      .i_clk        (clk),
      .i_enable     (enable),
      .i_test_enable(test_enable),
      .o_gclk       (gclk)
  );

  // Count the gated clock's rising edges
  always @(posedge gclk) gated_edges++;

  // Check that a high gated clock only follows a high clock
  always @(gclk) begin
    if (gclk && !clk) begin
      $display("FAIL: gated clock high while the clock is low");
      num_failed++;
    end
  end

  task automatic run_case(input logic functional, input logic test);
    int expected;
    @(negedge clk);
    enable = functional;
    test_enable = test;
    gated_edges = 0;
    repeat (CYCLES_PER_CASE) @(negedge clk);
    expected = (functional || test) ? CYCLES_PER_CASE : 0;
    if (gated_edges == expected) begin
      num_passed++;
    end else begin
      num_failed++;
      $display("FAIL: enable %0b test enable %0b: %0d gated edges, expected %0d", functional, test,
               gated_edges, expected);
    end
    $display("  enable %0b test enable %0b: %0d gated edges in %0d cycles", functional, test,
             gated_edges, CYCLES_PER_CASE);
  endtask

  initial begin
    enable = 1'b0;
    test_enable = 1'b0;
    num_passed = 0;
    num_failed = 0;
    repeat (2) @(negedge clk);

    // Walk every enable pair, and each change between them
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) begin
        run_case(first[1], first[0]);
        run_case(second[1], second[0]);
      end
    end

    $display("%0d passed, %0d failed", num_passed, num_failed);
    $finish;
  end

endmodule
