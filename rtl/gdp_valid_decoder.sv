// Emit slot decoder

module gdp_valid_decoder
  import gdp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_test_enable,
    input  logic                            i_advance,
    // Only the growth slot numbers of the policy are used here, the updater reads the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    input  prog_t                           i_prog,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_INSTANCES-1:0] i_bitmap,
    input  logic                            i_prog_ok,
    output logic        [    NUM_SLOTS-1:0] o_emitted_p2,
    output logic signed [     GROWTH_W-1:0] o_growth_ip4a,
    output logic signed [     GROWTH_W-1:0] o_growth_ip4b,
    output logic signed [     GROWTH_W-1:0] o_growth_udp,
    output hdr_map_t                        o_map,
    output logic                            o_hdr_over
);

  localparam int unsigned HEAD_STAGE = 7;
  localparam int unsigned MAP_STAGE = 4;

  // Slot groups for the prefix sums
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUP_LEVELS = $clog2(GROUP_SIZE);
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP_SIZE;
  localparam int unsigned BASE_LEVELS = $clog2(NUM_GROUPS);

  // Widths of the length sums
  localparam int unsigned LEN_W = LEN_M1_W + 1;
  localparam int unsigned GROUP_SUM_W = $clog2(GROUP_SIZE * (1 << LEN_M1_W) + 1);
  localparam int unsigned SAT_W = HDR_LEN_W;
  localparam int unsigned HDR_SUM_W = $clog2(NUM_GROUPS * ((1 << SAT_W) - 1) + 1);
  localparam int unsigned TERM_W = LEN_W + 1;
  localparam int unsigned GROWTH_CUT = 4;

  // Growth results
  localparam int unsigned NUM_GROWTHS = 3;
  localparam int unsigned GROWTH_IP4A = 0;
  localparam int unsigned GROWTH_IP4B = 1;
  localparam int unsigned GROWTH_UDP = 2;

  typedef logic [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic [HDR_SUM_W-1:0] hdr_sum_t;
  typedef logic signed [GROWTH_W-1:0] growth_t;

  // Gated stage clock
  logic stage_clk;

  // Stage 2 registers
  logic [NUM_SLOTS-1:0] emitted_p2_nxt;
  logic [NUM_SLOTS-1:0] pushed_p2_nxt;
  logic [NUM_SLOTS-1:0] popped_p2_nxt;
  logic [NUM_SLOTS-1:0] emitted_p2_r;
  logic [NUM_SLOTS-1:0] pushed_p2_r;
  logic [NUM_SLOTS-1:0] popped_p2_r;
  logic [NUM_SLOTS-1:0][LEN_M1_W-1:0] len_m1_p2_r;
  logic [NUM_SLOTS-1:0][PHV_ADDR_W-1:0] base_p2_r;
  logic [NUM_GROWTHS-1:0][SLOT_W-1:0] growth_slot_p2_r;

  // Stage 2 sums
  group_sum_t group_sum[GROUP_LEVELS+1][NUM_SLOTS];
  logic signed [TERM_W-1:0] growth_term[NUM_SLOTS];

  // Stage 3 registers
  logic [NUM_SLOTS-1:0][SAT_W-1:0] group_prefix_p3_nxt;
  logic [NUM_GROUPS-1:0][SAT_W-1:0] group_total_p3_nxt;
  logic [NUM_SLOTS-1:0][PHV_ADDR_W-1:0] part_delta_p3_nxt;
  logic [NUM_SLOTS-1:0][SAT_W-1:0] group_prefix_p3_r;
  logic [NUM_GROUPS-1:0][SAT_W-1:0] group_total_p3_r;
  logic [NUM_SLOTS-1:0][PHV_ADDR_W-1:0] part_delta_p3_r;
  logic [NUM_SLOTS-1:0] emitted_p3_r;

  // Stage 3 sums
  hdr_sum_t base_sum[BASE_LEVELS+1][NUM_GROUPS];
  hdr_sum_t group_base[NUM_GROUPS];
  hdr_sum_t hdr_sum;
  hdr_sum_t slot_offset[NUM_SLOTS];

  // Stage 4 to head registers
  hdr_map_t map_p4_nxt;
  logic hdr_over_p4_nxt;
  growth_t growth_p4_nxt[NUM_GROWTHS];
  hdr_map_t map_r[HEAD_STAGE:MAP_STAGE];
  logic hdr_over_r[HEAD_STAGE:MAP_STAGE];
  growth_t growth_p4_r[NUM_GROWTHS];

  // Size a growth tree level, one bit per level up to the result width
  function automatic int unsigned node_width(input int unsigned level);
    return (TERM_W + level < GROWTH_W) ? TERM_W + level : GROWTH_W;
  endfunction

  // Clamp a length sum to the byte range
  function automatic logic [SAT_W-1:0] saturate(input group_sum_t value);
    return (|value[GROUP_SUM_W-1:SAT_W]) ? '1 : value[SAT_W-1:0];
  endfunction

  // Gate the stage clock with the advance
  gdp_clock_gate u_stage_gate (
      .i_clk        (i_clk),
      .i_enable     (i_advance),
      .i_test_enable(i_test_enable),
      .o_gclk       (stage_clk)
  );

  // Decode each slot against the bitmap
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic present;
      logic push;
      logic pop;
      present = i_bitmap[i_prog.slots[s].index];
      push = i_prog.slots[s].push;
      pop = i_prog.slots[s].pop;
      emitted_p2_nxt[s] = i_prog_ok & (present | push) & ~pop;
      pushed_p2_nxt[s] = push & ~pop & ~present;
      popped_p2_nxt[s] = pop & ~push & present;
    end
  end

  always_ff @(posedge stage_clk) begin
    emitted_p2_r <= emitted_p2_nxt;
    pushed_p2_r  <= pushed_p2_nxt;
    popped_p2_r  <= popped_p2_nxt;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      len_m1_p2_r[s] <= i_prog.slots[s].len_m1;
      base_p2_r[s]   <= i_prog.slots[s].base;
    end
    growth_slot_p2_r[GROWTH_IP4A] <= i_prog.policy.ip4a_slot;
    growth_slot_p2_r[GROWTH_IP4B] <= i_prog.policy.ip4b_slot;
    growth_slot_p2_r[GROWTH_UDP]  <= i_prog.policy.udp_slot;
  end

  // Prefix the emitted lengths inside each group of eight slots
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      group_sum[0][s] = emitted_p2_r[s] ? GROUP_SUM_W'(len_m1_p2_r[s]) + 1'b1 : '0;
    end

    for (int unsigned level = 0; level < GROUP_LEVELS; level++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        group_sum[level+1][s] = group_sum[level][s];
        if (s[level]) begin
          group_sum[level+1][s] = group_sum[level][s] + group_sum[level][((s>>level)<<level)-1];
        end
      end
    end

    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      group_sum_t preceding;
      preceding = (s % GROUP_SIZE == 0) ? '0 : group_sum[GROUP_LEVELS][s-1];
      group_prefix_p3_nxt[s] = saturate(preceding);
      part_delta_p3_nxt[s] = base_p2_r[s] - preceding[PHV_ADDR_W-1:0];
    end

    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_total_p3_nxt[group] = saturate(group_sum[GROUP_LEVELS][group*GROUP_SIZE+GROUP_SIZE-1]);
    end
  end

  // Sign the pushed and popped lengths
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      growth_term[s] = '0;
      if (pushed_p2_r[s]) begin
        growth_term[s] = $signed(TERM_W'(len_m1_p2_r[s]) + 1'b1);
      end else if (popped_p2_r[s]) begin
        growth_term[s] = $signed(~TERM_W'(len_m1_p2_r[s]));
      end
    end
  end

  // Sum the terms behind each growth slot in a balanced tree, cut into stages 2 and 3
  for (genvar growth = 0; growth < NUM_GROWTHS; growth++) begin : g_growth
    for (genvar level = 0; level <= SLOT_W; level++) begin : g_level
      localparam int unsigned NODE_W = node_width(level);
      logic signed [NODE_W-1:0] node[NUM_SLOTS>>level];

      if (level == 0) begin : g_leaf
        always_comb begin
          for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
            node[s] = '0;
            if (s > growth_slot_p2_r[growth]) begin
              node[s] = growth_term[s];
            end
          end
        end
      end else if (level == GROWTH_CUT + 1) begin : g_cut
        localparam int unsigned BELOW_W = node_width(level - 1);
        logic signed [BELOW_W-1:0] node_p3_r[NUM_SLOTS>>(level-1)];

        always_ff @(posedge stage_clk) begin
          node_p3_r <= g_level[level-1].node;
        end

        always_comb begin
          for (int unsigned n = 0; n < (NUM_SLOTS >> level); n++) begin
            node[n] = node_p3_r[2*n] + node_p3_r[2*n+1];
          end
        end
      end else begin : g_sum
        always_comb begin
          for (int unsigned n = 0; n < (NUM_SLOTS >> level); n++) begin
            node[n] = g_level[level-1].node[2*n] + g_level[level-1].node[2*n+1];
          end
        end
      end
    end

    assign growth_p4_nxt[growth] = g_level[SLOT_W].node[0];
  end

  always_ff @(posedge stage_clk) begin
    group_prefix_p3_r <= group_prefix_p3_nxt;
    group_total_p3_r <= group_total_p3_nxt;
    part_delta_p3_r <= part_delta_p3_nxt;
    emitted_p3_r <= emitted_p2_r;
  end

  // Prefix the group totals into group bases and the header length
  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      base_sum[0][group] = HDR_SUM_W'(group_total_p3_r[group]);
    end

    for (int unsigned level = 0; level < BASE_LEVELS; level++) begin
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        base_sum[level+1][group] = base_sum[level][group];
        if (group[level]) begin
          base_sum[level+1][group] = base_sum[level][group]
              + base_sum[level][((group>>level)<<level)-1];
        end
      end
    end

    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_base[group] = (group == 0) ? '0 : base_sum[BASE_LEVELS][group-1];
    end
    hdr_sum = base_sum[BASE_LEVELS][NUM_GROUPS-1];
  end

  // Build the header map for the crossbar
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_offset[s] = group_base[s/GROUP_SIZE] + HDR_SUM_W'(group_prefix_p3_r[s]);
      map_p4_nxt.emitted[s] = emitted_p3_r[s] && (slot_offset[s] < HDR_SUM_W'(MAX_HDR_BYTES));
      map_p4_nxt.offset[s] = slot_offset[s][HDR_LEN_W-1:0];
      map_p4_nxt.delta[s] = part_delta_p3_r[s] - group_base[s/GROUP_SIZE][PHV_ADDR_W-1:0];
    end

    hdr_over_p4_nxt = hdr_sum > HDR_SUM_W'(MAX_HDR_BYTES);
    map_p4_nxt.hdr_len = hdr_over_p4_nxt ? HDR_LEN_W'(MAX_HDR_BYTES) : hdr_sum[HDR_LEN_W-1:0];
  end

  always_ff @(posedge stage_clk) begin
    map_r[MAP_STAGE] <= map_p4_nxt;
    hdr_over_r[MAP_STAGE] <= hdr_over_p4_nxt;
    growth_p4_r <= growth_p4_nxt;
  end

  // Carry the map to the head
  for (genvar stage = MAP_STAGE + 1; stage <= HEAD_STAGE; stage++) begin : g_carry
    always_ff @(posedge stage_clk) begin
      map_r[stage] <= map_r[stage-1];
      hdr_over_r[stage] <= hdr_over_r[stage-1];
    end
  end

  assign o_emitted_p2 = emitted_p2_r;
  assign o_growth_ip4a = growth_p4_r[GROWTH_IP4A];
  assign o_growth_ip4b = growth_p4_r[GROWTH_IP4B];
  assign o_growth_udp = growth_p4_r[GROWTH_UDP];
  assign o_map = map_r[HEAD_STAGE];
  assign o_hdr_over = hdr_over_r[HEAD_STAGE];

  // Assertions
`ifndef SYNTHESIS
  // The unit has no reset and no valid bits, so only checks that hold for any register contents
  // are made here, with no disable condition.
  property p_push_pop_exclusive;
    @(posedge i_clk) i_advance |-> (pushed_p2_nxt & popped_p2_nxt) == '0;
  endproperty

  property p_popped_not_emitted;
    @(posedge i_clk) i_advance |-> (popped_p2_nxt & emitted_p2_nxt) == '0;
  endproperty

  property p_hdr_len_cap;
    @(posedge i_clk) i_advance |-> map_p4_nxt.hdr_len <= HDR_LEN_W'(MAX_HDR_BYTES);
  endproperty

  property p_over_at_cut;
    @(posedge i_clk)
      i_advance && hdr_over_p4_nxt |-> map_p4_nxt.hdr_len == HDR_LEN_W'(MAX_HDR_BYTES);
  endproperty

  a_push_pop_exclusive :
  assert property (p_push_pop_exclusive);
  a_popped_not_emitted :
  assert property (p_popped_not_emitted);
  a_hdr_len_cap :
  assert property (p_hdr_len_cap);
  a_over_at_cut :
  assert property (p_over_at_cut);
`endif

endmodule
