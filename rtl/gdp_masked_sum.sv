// Masked ones-complement carry-save sum

module gdp_masked_sum #(
    parameter int unsigned NUM_IN  = 112,
    parameter int unsigned NUM_OUT = 2,
    parameter int unsigned WORD_W  = 16
) (
    input  logic [ NUM_IN-1:0][WORD_W-1:0] i_word,
    input  logic [ NUM_IN-1:0]             i_mask,
    output logic [NUM_OUT-1:0][WORD_W-1:0] o_row
);

  // Count the rows left after a number of 3:2 levels
  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned rows;
    rows = NUM_IN;
    for (int unsigned step = 0; step < level; step++) begin
      if (rows > NUM_OUT) begin
        rows = 2 * (rows / 3) + rows % 3;
      end
    end
    return rows;
  endfunction

  // Count the levels needed to reach NUM_OUT rows
  function automatic int unsigned tree_depth();
    int unsigned rows;
    int unsigned levels;
    rows   = NUM_IN;
    levels = 0;
    while (rows > NUM_OUT) begin
      rows   = 2 * (rows / 3) + rows % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned DEPTH = tree_depth();
  localparam int unsigned LAST_ROWS = rows_at(DEPTH);

  if (NUM_OUT < 2) begin : g_bad_out
    $error("gdp_masked_sum needs NUM_OUT of at least 2");
  end

  for (genvar level = 0; level <= DEPTH; level++) begin : g_level
    localparam int unsigned ROWS = rows_at(level);
    logic [ROWS-1:0][WORD_W-1:0] row;

    if (level == 0) begin : g_mask
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        assign row[r] = i_mask[r] ? i_word[r] : '0;
      end
    end else begin : g_compress
      localparam int unsigned PREV = rows_at(level - 1);
      localparam int unsigned GROUPS = PREV / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_csa
        logic [WORD_W-1:0] a;
        logic [WORD_W-1:0] b;
        logic [WORD_W-1:0] c;
        logic [WORD_W-1:0] carry;

        assign a = g_level[level-1].row[3*group];
        assign b = g_level[level-1].row[3*group+1];
        assign c = g_level[level-1].row[3*group+2];
        assign carry = (a & b) | (a & c) | (b & c);
        assign row[2*group] = a ^ b ^ c;

        // Rotate the top carry into bit 0, which is the end-around carry of a ones-complement sum
        assign row[2*group+1] = {carry[WORD_W-2:0], carry[WORD_W-1]};
      end

      for (genvar r = 0; r < PREV % 3; r++) begin : g_pass
        assign row[2*GROUPS+r] = g_level[level-1].row[3*GROUPS+r];
      end
    end
  end

  // Pad the last level to the output rows
  for (genvar r = 0; r < NUM_OUT; r++) begin : g_out
    if (r < LAST_ROWS) begin : g_used
      assign o_row[r] = g_level[DEPTH].row[r];
    end else begin : g_zero
      assign o_row[r] = '0;
    end
  end

endmodule
