// Gate-level unknown output bookkeeping
// The including module declares NUM_OUTPUTS, PHV_W, cycle and failed.

  integer x_count;
  integer x_first_cycle;
  reg [8*16-1:0] x_first_name;
  reg [8*16-1:0] output_name[NUM_OUTPUTS];
  integer x_cycles[NUM_OUTPUTS];
  integer x_first[NUM_OUTPUTS];
  integer x_last[NUM_OUTPUTS];

  // Count the unknown bits of a value
  function automatic integer count_x(input [PHV_W-1:0] value, input integer width);
    integer bit_index;
    begin
      count_x = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if ($isunknown(value[bit_index])) count_x = count_x + 1;
    end
  endfunction

  // Record one unknown output
  task automatic note_x(input integer slot, input [8*16-1:0] name, input integer width,
                        input [PHV_W-1:0] value);
    begin
      output_name[slot] = name;
      if (x_cycles[slot] == 0) x_first[slot] = cycle;
      x_cycles[slot] = x_cycles[slot] + 1;
      x_last[slot] = cycle;
      x_count = x_count + 1;
      if (x_first_cycle < 0) begin
        x_first_cycle = cycle;
        x_first_name  = name;
      end
      if (x_count <= 20)
        $display(
            "gls traffic: cycle %0d, %0s has %0d unknown bits of %0d",
            cycle,
            name,
            count_x(
                value, width
            ),
            width
        );
    end
  endtask

  // Clear the unknown output records
  task automatic clear_unknowns;
    integer slot;
    begin
      x_count = 0;
      x_first_cycle = -1;
      x_first_name = "";
      for (slot = 0; slot < NUM_OUTPUTS; slot = slot + 1) begin
        output_name[slot] = "";
        x_cycles[slot] = 0;
        x_first[slot] = -1;
        x_last[slot] = -1;
      end
    end
  endtask

  // Report each unknown output, and fail on any
  task automatic report_unknowns;
    integer slot;
    begin
      for (slot = 0; slot < NUM_OUTPUTS; slot = slot + 1) begin
        if (x_cycles[slot] > 0)
          $display(
              "gls traffic: %0s unknown in %0d checked cycles, cycles %0d to %0d",
              output_name[slot],
              x_cycles[slot],
              x_first[slot],
              x_last[slot]
          );
      end
      if (x_count > 0) begin
        failed = failed + 1;
        $display("gls traffic: first unknown output %0s in cycle %0d after reset", x_first_name,
                 x_first_cycle);
      end
    end
  endtask
