// Match-action exact-match ways

module gdp_ma_match
  import gdp_pkg::NUM_BANKS;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Pipeline
    input logic                                   i_advance,
    input slot_t   [   LAST_CYC:0]                i_slot,
    input ma_cfg_t [NUM_BANKS-1:0]                i_cfg,
    input logic    [    KEY_W-1:0]                i_match_key,
    input logic    [ NUM_WAYS-1:0][ROW_IDX_W-1:0] i_row_hash,

    // Row requests
    input  logic                 i_row_req,
    input  logic                 i_row_readback,
    input  logic                 i_row_way,
    input  logic [ROW_IDX_W-1:0] i_row_index,
    input  row_t                 i_row_entry,
    input  logic [NUM_BANKS-1:0] i_row_valid,
    output logic                 o_row_done,
    output row_t                 o_row_rd_entry,
    output logic [NUM_BANKS-1:0] o_row_rd_valid,

    // Lookup result
    output logic [ACTION_IDX_W-1:0] o_action,
    output logic [      DATA_W-1:0] o_action_data,
    output logic                    o_ev_hit,
    output logic                    o_ev_miss,
    output logic                    o_ev_dup_hit
);

  // Slots at the read and compare cycles
  slot_t                                                  read_slot;
  slot_t                                                  compare_slot;
  logic                                                   lookup_read;
  logic                                                   lookup_compare;
  logic                                                   lookup_done;

  // Row requests
  logic                                                   row_take;
  logic                                                   commit;
  logic                                                   readback;
  logic                                                   row_done_r;
  logic                                                   readback_way_r;
  logic  [   NUM_BANKS-1:0]                               readback_valid_r;

  // Ways
  logic  [    NUM_WAYS-1:0]                               way_ren;
  logic  [    NUM_WAYS-1:0][ROW_IDX_W-1:0]                way_raddr;
  logic  [    NUM_WAYS-1:0]                               way_wen;
  logic  [    NUM_WAYS-1:0][    ROW_W-1:0]                way_rdata;
  row_t  [    NUM_WAYS-1:0]                               way_row;

  // Row valid bits
  logic  [    NUM_WAYS-1:0][ NUM_ROWS-1:0][NUM_BANKS-1:0] row_valid_r;
  logic  [    NUM_WAYS-1:0]                               lookup_valid_r;

  // Compare
  logic                                                   fresh_r;
  logic  [    NUM_WAYS-1:0]                               fresh_hit;
  logic  [ACTION_IDX_W-1:0]                               fresh_action;
  logic  [      DATA_W-1:0]                               fresh_data;
  logic                                                   hold_load;
  logic                                                   hold_clk;
  logic  [    NUM_WAYS-1:0]                               hold_hit_r;
  logic  [ACTION_IDX_W-1:0]                               hold_action_r;
  logic  [      DATA_W-1:0]                               hold_data_r;
  logic  [    NUM_WAYS-1:0]                               hit;
  logic  [ACTION_IDX_W-1:0]                               row_action;
  logic  [      DATA_W-1:0]                               row_data;
  logic  [ACTION_IDX_W-1:0]                               action_nxt;
  logic  [      DATA_W-1:0]                               action_data_nxt;

  // Find the looking-up slots
  assign read_slot = i_slot[CYC_ROW_READ];
  assign compare_slot = i_slot[CYC_COMPARE];

  assign lookup_read = read_slot.valid && (read_slot.kind == SLOT_PHV) && read_slot.apply &&
      i_advance;
  assign lookup_compare = compare_slot.valid && (compare_slot.kind == SLOT_PHV) &&
      compare_slot.apply;
  assign lookup_done = lookup_compare && i_advance;

  // Take a row request in a cycle without a lookup read. The cycle after a done pulse is
  // skipped, so a request that is slow to drop is never taken twice.
  assign row_take = i_row_req && !lookup_read && !row_done_r;
  assign commit = row_take && !i_row_readback;
  assign readback = row_take && i_row_readback;
  assign o_row_done = row_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_done_r <= 1'b0;
    end else begin
      row_done_r <= row_take;
    end
  end

  // Drive the way ports. Writes are held off during reset, which keeps the rows, because the
  // request comes from registers that are still unknown in its first cycle.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    assign way_ren[way]   = lookup_read || (readback && (i_row_way == 1'(way)));
    assign way_raddr[way] = lookup_read ? i_row_hash[way] : i_row_index;
    assign way_wen[way]   = commit && (i_row_way == 1'(way)) && i_rst_n;

    gdp_rf_128x64 #(
        .DEPTH(NUM_ROWS),
        .WIDTH(ROW_W)
    ) u_way (
        .i_clk  (i_clk),
        .i_ren  (way_ren[way]),
        .i_raddr(way_raddr[way]),
        .o_rdata(way_rdata[way]),
        .i_wen  (way_wen[way]),
        .i_waddr(i_row_index),
        .i_wdata(i_row_entry)
    );

    assign way_row[way] = way_rdata[way];
  end

  // Write both valid bits of a committed row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else if (commit) begin
      row_valid_r[i_row_way][i_row_index] <= i_row_valid;
    end
  end

  // Register the lookup's valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r        <= 1'b0;
      lookup_valid_r <= '0;
    end else begin
      fresh_r <= lookup_read;
      if (lookup_read) begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          lookup_valid_r[way] <= row_valid_r[way][i_row_hash[way]][read_slot.bank];
        end
      end
    end
  end

  // Register the readback's valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_way_r   <= 1'b0;
      readback_valid_r <= '0;
    end else if (readback) begin
      readback_way_r   <= i_row_way;
      readback_valid_r <= row_valid_r[i_row_way][i_row_index];
    end
  end

  assign o_row_rd_entry = way_row[readback_way_r];
  assign o_row_rd_valid = readback_valid_r;

  // Compare both ways, way A first
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      fresh_hit[way] = lookup_valid_r[way] && (way_row[way].key == i_match_key);
    end
    fresh_action = fresh_hit[0] ? way_row[0].action : way_row[1].action;
    fresh_data   = fresh_hit[0] ? way_row[0].data : way_row[1].data;
  end

  // Hold the result through a stall. The RAM output is lost after the first cycle in cycle 4,
  // and a readback may reuse the port while the slot waits.
  assign hold_load = fresh_r && !i_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_hit_r <= '0;
    end else if (hold_load) begin
      hold_hit_r <= fresh_hit;
    end
  end

  gdp_clock_gate u_hold_gate (
      .i_clk        (i_clk),
      .i_enable     (hold_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_action_r <= fresh_action;
    hold_data_r   <= fresh_data;
  end

  assign hit             = fresh_r ? fresh_hit : hold_hit_r;
  assign row_action      = fresh_r ? fresh_action : hold_action_r;
  assign row_data        = fresh_r ? fresh_data : hold_data_r;

  // Fall back to the bank's default on a miss
  assign action_nxt      = (|hit) ? row_action : i_cfg[compare_slot.bank].default_action;
  assign action_data_nxt = (|hit) ? row_data : i_cfg[compare_slot.bank].default_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_action      <= '0;
      o_action_data <= '0;
    end else if (lookup_done) begin
      o_action      <= action_nxt;
      o_action_data <= action_data_nxt;
    end
  end

  // Raise the events as the slot leaves cycle 4
  assign o_ev_hit     = lookup_done && (|hit);
  assign o_ev_miss    = lookup_done && !(|hit);
  assign o_ev_dup_hit = lookup_done && (&hit);

  // Assertions
`ifndef SYNTHESIS
  logic lookup_result;

  assign lookup_result = (i_slot[CYC_ACTION_READ].valid &&
      (i_slot[CYC_ACTION_READ].kind == SLOT_PHV) && i_slot[CYC_ACTION_READ].apply) ||
      (i_slot[CYC_ARRAY_READ].valid && (i_slot[CYC_ARRAY_READ].kind == SLOT_PHV) &&
      i_slot[CYC_ARRAY_READ].apply);

  property p_no_collision(int way);
    @(posedge i_clk) disable iff (!i_rst_n)
      !(way_ren[way] && way_wen[way] && (way_raddr[way] == i_row_index));
  endproperty

  property p_read_apart_from_write;
    @(posedge i_clk) disable iff (!i_rst_n) !(lookup_read && (way_wen != '0));
  endproperty

  property p_done_with_request;
    @(posedge i_clk) disable iff (!i_rst_n) o_row_done |-> i_row_req;
  endproperty

  property p_one_done;
    @(posedge i_clk) disable iff (!i_rst_n) o_row_done |=> !o_row_done;
  endproperty

  property p_request_drops;
    @(posedge i_clk) disable iff (!i_rst_n) o_row_done |=> !i_row_req;
  endproperty

  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_row_req && !o_row_done |=> i_row_req && $stable(
        {i_row_readback, i_row_way, i_row_index, i_row_entry, i_row_valid}
    );
  endproperty

  property p_request_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_row_req |-> !$isunknown(
        {i_row_readback, i_row_way, i_row_index, i_row_valid}
    );
  endproperty

  property p_read_reaches_compare;
    @(posedge i_clk) disable iff (!i_rst_n) lookup_read |=> lookup_compare;
  endproperty

  property p_hash_known;
    @(posedge i_clk) disable iff (!i_rst_n) lookup_read |-> !$isunknown(
        i_row_hash
    );
  endproperty

  property p_key_known;
    @(posedge i_clk) disable iff (!i_rst_n) lookup_compare |-> !$isunknown(
        i_match_key
    );
  endproperty

  property p_one_result;
    @(posedge i_clk) disable iff (!i_rst_n) lookup_done |-> o_ev_hit != o_ev_miss;
  endproperty

  property p_dup_is_hit;
    @(posedge i_clk) disable iff (!i_rst_n) o_ev_dup_hit |-> o_ev_hit;
  endproperty

  property p_events_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_row_done, o_ev_hit, o_ev_miss, o_ev_dup_hit}
    );
  endproperty

  property p_action_known;
    @(posedge i_clk) disable iff (!i_rst_n) lookup_result |-> !$isunknown(
        {o_action, o_action_data}
    );
  endproperty

  property p_readback_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) readback |=> !$isunknown(
        o_row_rd_valid
    );
  endproperty

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_check_way
    a_no_collision :
    assert property (p_no_collision(way));
  end

  a_read_apart_from_write :
  assert property (p_read_apart_from_write);
  a_done_with_request :
  assert property (p_done_with_request);
  a_one_done :
  assert property (p_one_done);
  a_request_drops :
  assume property (p_request_drops);
  a_request_stable :
  assume property (p_request_stable);
  a_request_known :
  assume property (p_request_known);
  a_read_reaches_compare :
  assume property (p_read_reaches_compare);
  a_hash_known :
  assume property (p_hash_known);
  a_key_known :
  assume property (p_key_known);
  a_one_result :
  assert property (p_one_result);
  a_dup_is_hit :
  assert property (p_dup_is_hit);
  a_events_known :
  assert property (p_events_known);
  a_action_known :
  assert property (p_action_known);
  a_readback_valid_known :
  assert property (p_readback_valid_known);
`endif

endmodule
