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

  // Check that the gated clock moves only with a clock edge of the same direction. The clock
  // rises at 5 + 10k and falls at 10k, so an edge at any other time is a glitch.
  always @(posedge gclk) begin
    if ($time % 10 != 5) begin
      $display("FAIL: gated clock rose at %0t, away from a rising clock edge", $time);
      num_failed++;
    end
  end

  always @(negedge gclk) begin
    if ($time % 10 != 0) begin
      $display("FAIL: gated clock fell at %0t, away from a falling clock edge", $time);
      num_failed++;
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      num_passed++;
    end else begin
      num_failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Change the enables at an offset after a rising edge, 1 to 4 in the high phase or 6 to 9
  // in the low phase. The latch passes the new pair at the next rising edge either way and
  // holds the gated clock through the high phase. A pulse restores the old pair 2 later in
  // the same phase and must leave no trace.
  task automatic change_at(input int offset, input logic [1:0] old_pair, input logic [1:0] new_pair,
                           input bit pulse);
    logic  held;
    int    expected;
    string name;
    name = $sformatf("enables %b to %b at %0d", old_pair, new_pair, offset);
    if (pulse) name = {name, " and back"};
    @(negedge clk);
    {enable, test_enable} = old_pair;
    @(posedge clk);
    #(offset);
    held = gclk;
    gated_edges = 0;
    {enable, test_enable} = new_pair;
    if (pulse) begin
      #2;
      {enable, test_enable} = old_pair;
    end
    if (offset < 5) begin
      #(4 - offset - (pulse ? 2 : 0));
      check(gclk === held, {name, ": gated clock moved in the high phase"});
    end
    @(posedge clk);
    #1;
    @(posedge clk);
    #1;
    expected = (pulse ? |old_pair : |new_pair) ? 2 : 0;
    check(gated_edges == expected, $sformatf(
          "%s: %0d gated edges, expected %0d", name, gated_edges, expected));
  endtask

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

    // Change the enables inside each phase, for good and as a short pulse
    $display("  enables changed while the clock is high and late in the low phase");
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) begin
        if (first == second) continue;
        change_at(2, 2'(first), 2'(second), 1'b0);
        change_at(9, 2'(first), 2'(second), 1'b0);
        change_at(1, 2'(first), 2'(second), 1'b1);
        change_at(6, 2'(first), 2'(second), 1'b1);
      end
    end

    $display("%0d passed, %0d failed", num_passed, num_failed);
    $finish;
  end

endmodule
