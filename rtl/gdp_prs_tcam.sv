// Parse graph TCAM

module gdp_prs_tcam
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,
    input logic i_advance,

    // Lookup ports, one per stage
    input  key_t    [NUM_STAGES-1:0] i_key,
    output logic    [NUM_STAGES-1:0] o_hit,
    output action_t [NUM_STAGES-1:0] o_action,

    // Commit and readback
    input  logic                     i_commit,
    input  logic   [ENTRY_IDX_W-1:0] i_commit_idx,
    input  entry_t                   i_commit_entry,
    input  logic   [ENTRY_IDX_W-1:0] i_read_idx,
    output entry_t                   o_read_entry
);

  localparam int unsigned PREFIX_LEVELS = ENTRY_IDX_W;

  // Entry storage
  logic    [NUM_ENTRIES-1:0][      KEY_W-1:0] value;
  logic    [NUM_ENTRIES-1:0][      KEY_W-1:0] mask;
  logic    [NUM_ENTRIES-1:0][      KEY_W-1:0] care_one;
  logic    [NUM_ENTRIES-1:0][      KEY_W-1:0] care_zero;
  action_t [NUM_ENTRIES-1:0]                  action;
  logic    [NUM_ENTRIES-1:0]                  valid_r;
  logic    [NUM_ENTRIES-1:0]                  valid_nxt;
  logic    [NUM_ENTRIES-1:0]                  key_write;
  logic    [NUM_ENTRIES-1:0]                  action_write;
  logic    [NUM_ENTRIES-1:0]                  entry_clk;

  // Pending action
  logic                                       pending_r;
  logic                                       pending_write;
  logic    [ENTRY_IDX_W-1:0]                  pending_idx_r;
  action_t                                    pending_action_r;
  logic                                       pending_clk;

  // Held actions
  logic                                       freeze_r;
  logic                                       freeze_nxt;
  logic                                       hold_load;
  logic                                       hold_clk;
  action_t [ NUM_STAGES-1:0]                  resolved;
  action_t [ NUM_STAGES-1:0]                  hold_action_r;

  // Lookups
  logic    [ NUM_STAGES-1:0][NUM_ENTRIES-1:0] match;
  logic    [ NUM_STAGES-1:0][NUM_ENTRIES-1:0] match_r;
  logic    [ NUM_STAGES-1:0][NUM_ENTRIES-1:0] match_nxt;
  logic    [ NUM_STAGES-1:0][NUM_ENTRIES-1:0] first;

  // Readback
  logic    [NUM_ENTRIES-1:0]                  read_select;

  // Select the writes. Reset keeps the contents, so no write lands in a reset cycle.
  assign pending_write = pending_r & i_rst_n;

  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
    logic    [KEY_W-1:0] value_r;
    logic    [KEY_W-1:0] mask_r;
    action_t             action_r;

    assign key_write[entry] = i_commit & i_rst_n & (i_commit_idx == ENTRY_IDX_W'(entry));
    assign action_write[entry] = pending_write & (pending_idx_r == ENTRY_IDX_W'(entry));

    gdp_clock_gate u_entry_gate (
        .i_clk        (i_clk),
        .i_enable     (key_write[entry] | action_write[entry]),
        .i_test_enable(i_test_enable),
        .o_gclk       (entry_clk[entry])
    );

    // Write the key half with the request and the action one cycle later
    always_ff @(posedge entry_clk[entry]) begin
      if (key_write[entry]) begin
        value_r <= i_commit_entry.value;
        mask_r  <= i_commit_entry.mask;
      end
      if (action_write[entry]) begin
        action_r <= pending_action_r;
      end
    end

    assign value[entry]  = value_r;
    assign mask[entry]   = mask_r;
    assign action[entry] = action_r;
  end

  // Update the valid bits
  always_comb begin
    valid_nxt = valid_r;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (key_write[entry]) begin
        valid_nxt[entry] = i_commit_entry.valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // Keep the action for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= i_commit;
    end
  end

  gdp_clock_gate u_pending_gate (
      .i_clk        (i_clk),
      .i_enable     (i_commit),
      .i_test_enable(i_test_enable),
      .o_gclk       (pending_clk)
  );

  always_ff @(posedge pending_clk) begin
    pending_idx_r    <= i_commit_idx;
    pending_action_r <= i_commit_entry.action;
  end

  // Split each ternary bit into the key value that mismatches it
  assign care_one  = value & mask;
  assign care_zero = ~value & mask;

  // Compare every key with every entry
  always_comb begin
    for (int unsigned port = 0; port < NUM_STAGES; port++) begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        match[port][entry] = valid_r[entry] &
            ~|((i_key[port] & care_zero[entry]) | (~i_key[port] & care_one[entry]));
      end
    end
  end

  assign match_nxt = i_advance ? match : match_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= match_nxt;
    end
  end

  // Resolve the lowest match of each port
  for (genvar port = 0; port < NUM_STAGES; port++) begin : g_port
    logic [PREFIX_LEVELS:0][NUM_ENTRIES-1:0] upto;

    // Build a sparse prefix OR of the matches up to each entry
    assign upto[0] = match_r[port];

    for (genvar level = 0; level < PREFIX_LEVELS; level++) begin : g_level
      localparam int unsigned SPAN = 2 ** level;

      for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
        if ((entry / SPAN) % 2 == 1) begin : g_join
          assign upto[level+1][entry] = upto[level][entry] | upto[level][(entry/SPAN)*SPAN-1];
        end else begin : g_pass
          assign upto[level+1][entry] = upto[level][entry];
        end
      end
    end

    assign first[port] = match_r[port] & ~{upto[PREFIX_LEVELS][NUM_ENTRIES-2:0], 1'b0};

    // Mux the action with the one-hot select
    always_comb begin
      resolved[port] = '0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        resolved[port] = resolved[port] | (action[entry] & {ACTION_W{first[port][entry]}});
      end
    end

    assign o_action[port] = freeze_r ? hold_action_r[port] : resolved[port];
    assign o_hit[port] = upto[PREFIX_LEVELS][NUM_ENTRIES-1];
  end

  // Freeze the resolved actions when an action lands in a stall. The match registers still
  // hold the compare against the old entry then, so the live select would mix old and new.
  // The hit needs no copy, because it comes from the match registers alone.
  assign hold_load  = pending_write & ~i_advance & ~freeze_r;
  assign freeze_nxt = ~i_advance & (pending_r | freeze_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r <= 1'b0;
    end else begin
      freeze_r <= freeze_nxt;
    end
  end

  gdp_clock_gate u_hold_gate (
      .i_clk        (i_clk),
      .i_enable     (hold_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_action_r <= resolved;
  end

  // Read the entry for READBACK
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      read_select[entry] = i_read_idx == ENTRY_IDX_W'(entry);
    end
  end

  always_comb begin
    o_read_entry = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      o_read_entry.value  = o_read_entry.value | (value[entry] & {KEY_W{read_select[entry]}});
      o_read_entry.mask   = o_read_entry.mask | (mask[entry] & {KEY_W{read_select[entry]}});
      o_read_entry.valid  = o_read_entry.valid | (valid_r[entry] & read_select[entry]);
      o_read_entry.action = o_read_entry.action | (action[entry] & {ACTION_W{read_select[entry]}});
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] entry_enable;

  assign entry_enable = key_write | action_write;

  property p_commit_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_commit, i_advance}
    );
  endproperty

  property p_commit_idx_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !$isunknown(
        i_commit_idx
    );
  endproperty

  property p_commit_idx_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |-> 32'(i_commit_idx) < NUM_ENTRIES;
  endproperty

  property p_no_commit_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !i_commit;
  endproperty

  property p_commit_then_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |=> pending_r;
  endproperty

  property p_busy_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r |=> !pending_r;
  endproperty

  property p_action_after_key;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r |-> action_write[pending_idx_r];
  endproperty

  property p_freeze_after_stalled_write;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        freeze_r
    ) |-> $past(
        pending_r && !i_advance
    );
  endproperty

  property p_freeze_ends_on_advance;
    @(posedge i_clk) disable iff (!i_rst_n) i_advance |=> !freeze_r;
  endproperty

  property p_one_entry_written;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        entry_enable
    );
  endproperty

  property p_no_key_and_action_write;
    @(posedge i_clk) disable iff (!i_rst_n) !(|key_write && |action_write);
  endproperty

  property p_read_idx_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_read_idx
    );
  endproperty

  a_commit_known :
  assume property (p_commit_known);
  a_commit_idx_known :
  assume property (p_commit_idx_known);
  a_commit_idx_in_range :
  assume property (p_commit_idx_in_range);
  a_no_commit_while_busy :
  assume property (p_no_commit_while_busy);
  a_read_idx_known :
  assume property (p_read_idx_known);
  a_commit_then_busy :
  assert property (p_commit_then_busy);
  a_busy_one_cycle :
  assert property (p_busy_one_cycle);
  a_action_after_key :
  assert property (p_action_after_key);
  a_freeze_after_stalled_write :
  assert property (p_freeze_after_stalled_write);
  a_freeze_ends_on_advance :
  assert property (p_freeze_ends_on_advance);
  a_one_entry_written :
  assert property (p_one_entry_written);
  a_no_key_and_action_write :
  assert property (p_no_key_and_action_write);

  // Check the priority select of every port
  for (genvar port = 0; port < NUM_STAGES; port++) begin : g_port_check
    property p_first_one_hot;
      @(posedge i_clk) disable iff (!i_rst_n) o_hit[port] == $onehot(
          first[port]
      );
    endproperty

    property p_first_is_lowest;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_hit[port] |-> (((first[port] - 1'b1) & match_r[port]) == '0) && |(first[port] & match_r[port]);
    endproperty

    property p_match_held_in_stall;
      @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
          match_r[port]
      );
    endproperty

    a_first_one_hot :
    assert property (p_first_one_hot);
    a_first_is_lowest :
    assert property (p_first_is_lowest);
    property p_resolve_held_in_stall;
      @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
          o_hit[port]
      ) && $stable(
          o_action[port]
      );
    endproperty

    a_match_held_in_stall :
    assert property (p_match_held_in_stall);
    a_resolve_held_in_stall :
    assert property (p_resolve_held_in_stall);
  end
`endif

endmodule
