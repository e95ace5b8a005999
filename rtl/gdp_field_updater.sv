// Length and checksum updater

module gdp_field_updater
  import gdp_pkg::*;
#(
    // Layout runs sum fewer IPv4 headers, the other IPv4 slots take the UDP sum and length.
    parameter int unsigned IP4_SUMS = 2
) (
    input  logic                          i_clk,
    input  logic                          i_test_enable,
    input  logic                          i_advance,
    input  logic        [      PHV_W-1:0] i_phv,
    input  logic        [      PHV_W-1:0] i_phv_p2,
    // The offset and program number of the metadata are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_t                         i_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prog_t                         i_prog,
    input  logic        [  NUM_SLOTS-1:0] i_emitted_p2,
    input  logic signed [   GROWTH_W-1:0] i_growth_ip4a,
    input  logic signed [   GROWTH_W-1:0] i_growth_ip4b,
    input  logic signed [   GROWTH_W-1:0] i_growth_udp,
    output patch_t      [NUM_PATCHES-1:0] o_patch,
    output logic                          o_udp_zero,
    output logic                          o_len_wrap
);

  localparam int unsigned WORD_W = 16;
  localparam int unsigned END_W = WORD_ADDR_W + 1;
  localparam int unsigned LEN_SUM_W = WORD_W + 2;
  localparam int unsigned NUM_IP4 = 2;
  localparam int unsigned TREE_ROWS = 4;
  localparam int unsigned PARTIAL_TERMS = 3 + 2 * NUM_IP4;
  localparam int unsigned FINAL_TERMS = 2 + NUM_IP4;

  // Field positions in words from the slot base
  localparam logic [WORD_ADDR_W-1:0] IP4_LEN_WORD = 7'd1;
  localparam logic [WORD_ADDR_W-1:0] IP4_CSUM_WORD = 7'd5;
  localparam logic [WORD_ADDR_W-1:0] UDP_LEN_WORD = 7'd2;
  localparam logic [WORD_ADDR_W-1:0] UDP_CSUM_WORD = 7'd3;
  localparam logic [WORD_ADDR_W-1:0] PH4_FIRST_WORD = 7'd6;
  localparam logic [WORD_ADDR_W-1:0] PH4_WORDS = 7'd4;
  localparam logic [WORD_ADDR_W-1:0] PH6_FIRST_WORD = 7'd4;
  localparam logic [WORD_ADDR_W-1:0] PH6_WORDS = 7'd16;
  localparam logic [WORD_W-1:0] UDP_PROTOCOL = 16'd17;

  if (IP4_SUMS > NUM_IP4) begin : g_bad_sums
    $error("gdp_field_updater sums at most %0d IPv4 headers", NUM_IP4);
  end

  typedef logic [PHV_WORDS-1:0] word_mask_t;
  typedef logic [WORD_W-1:0] word_t;

  // Header words and checksum inputs carried down the stages
  typedef struct packed {
    logic [NUM_IP4-1:0][WORD_ADDR_W-1:0] ip4_word;
    word_t [NUM_IP4-1:0]                 ip4_len_old;
    logic [WORD_ADDR_W-1:0]              udp_word;
    word_t                               udp_len_old;
    logic                                ph_ipv6;
    logic                                tunnel;
    word_t                               csum_base;
    logic                                c_zero;
  } packet_t;

  // Updates that apply to the emitted headers
  typedef struct packed {
    logic [NUM_IP4-1:0] ip4_len;
    logic [NUM_IP4-1:0] ip4_csum;
    logic               udp_len;
    logic               udp_csum;
  } apply_t;

  // Stage registers
  typedef struct packed {
    word_mask_t [NUM_IP4-1:0]       ip4_mask;
    word_mask_t                     ph_mask;
    word_mask_t                     region_mask;
    logic [NUM_IP4-1:0][SLOT_W-1:0] ip4_slot;
    logic [NUM_IP4-1:0]             ip4_len_bit;
    logic [NUM_IP4-1:0]             ip4_csum_bit;
    logic [NUM_IP4-1:0]             ip4_above_udp;
    logic [SLOT_W-1:0]              udp_slot;
    logic [SLOT_W-1:0]              ph_slot;
    logic                           udp_len_bit;
    logic                           udp_csum_bit;
    packet_t                        packet;
  } stage2_t;

  typedef struct packed {
    word_t [NUM_IP4-1:0][TREE_ROWS-1:0] ip4_rows;
    word_t [TREE_ROWS-1:0]              udp_rows;
    apply_t                             apply;
    logic [NUM_IP4-1:0]                 ip4_in_region;
    packet_t                            packet;
  } stage3_t;

  typedef struct packed {
    word_t [NUM_IP4-1:0] ip4_sum;
    word_t               udp_sum;
    apply_t              apply;
    logic [NUM_IP4-1:0]  ip4_in_region;
    packet_t             packet;
  } stage4_t;

  typedef struct packed {
    word_t [NUM_IP4-1:0]                 ip4_sum;
    word_t [NUM_IP4-1:0]                 ip4_len_emit;
    logic [NUM_IP4-1:0]                  ip4_len_only;
    word_t                               udp_len_emit;
    apply_t                              apply;
    logic [NUM_IP4-1:0][WORD_ADDR_W-1:0] ip4_word;
    logic [WORD_ADDR_W-1:0]              udp_word;
    logic                                ph_ipv6;
    logic                                tunnel;
    logic                                c_zero;
    word_t                               partial;
    logic                                len_wrap;
  } stage5_t;

  typedef struct packed {
    patch_t [NUM_PATCHES-1:0] patch;
    logic                     udp_zero;
    logic                     len_wrap;
  } stage6_t;

  // Decode a word address, giving no bit past the PHV
  function automatic word_mask_t word_onehot(input logic [END_W-1:0] word);
    return word_mask_t'(1) << word;
  endfunction

  // Mark every word at or above an address
  function automatic word_mask_t words_from(input logic [END_W-1:0] first);
    word_mask_t mask;
    for (int unsigned w = 0; w < PHV_WORDS; w++) begin
      mask[w] = (END_W'(w) >= first);
    end
    return mask;
  endfunction

  // Turn start and end marks into ranges with a log-depth prefix XOR
  function automatic word_mask_t prefix_xor(input word_mask_t toggle);
    word_mask_t scan;
    scan = toggle;
    for (int unsigned span = 1; span < PHV_WORDS; span = span * 2) begin
      scan = scan ^ (scan << span);
    end
    return scan;
  endfunction

  // Find the word bounds of an even slot
  function automatic logic [END_W-1:0] slot_start(input logic [WORD_ADDR_W-1:0] base_word);
    return {1'b0, base_word};
  endfunction

  function automatic logic [END_W-1:0] slot_end(input logic [WORD_ADDR_W-1:0] base_word,
                                                input logic [4:0] half_len_m1);
    return slot_start(base_word) + END_W'(half_len_m1) + END_W'(1);
  endfunction

  function automatic word_t rotate_left(input word_t word);
    return {word[WORD_W-2:0], word[WORD_W-1]};
  endfunction

  // Gated stage clock
  logic                                           stage_clk;

  // Program fields
  policy_t                                        policy;
  slot_t       [    NUM_SLOTS-1:0]                slots;
  logic        [      NUM_IP4-1:0][   SLOT_W-1:0] ip4_slot;
  logic        [      NUM_IP4-1:0]                ip4_len_bit;
  logic        [      NUM_IP4-1:0]                ip4_csum_bit;

  // Stage 1
  word_t       [    PHV_WORDS-1:0]                word_p1;
  logic        [    NUM_SLOTS-1:0]                live_p1;
  logic        [    NUM_SLOTS-1:0]                region_slot_p1;
  word_mask_t                                     start_mark_p1;
  word_mask_t                                     end_mark_p1;
  word_mask_t                                     region_skip_p1;
  word_mask_t                                     region_mask_p1;
  word_mask_t                                     ph_mask_p1;
  word_mask_t  [      NUM_IP4-1:0]                ip4_mask_p1;
  logic        [      NUM_IP4-1:0][    END_W-1:0] ip4_start_p1;
  logic        [      NUM_IP4-1:0][    END_W-1:0] ip4_end_p1;
  logic        [      NUM_IP4-1:0]                ip4_above_udp_p1;
  word_t       [      NUM_IP4-1:0]                ip4_len_old_p1;
  logic        [        END_W-1:0]                udp_start_p1;
  logic        [        END_W-1:0]                ph_first_p1;
  logic        [        END_W-1:0]                ph_last_p1;
  word_t                                          udp_len_old_p1;
  word_t                                          csum_base_p1;

  // Stage 2
  stage2_t                                        stage2_nxt;
  stage2_t                                        stage2_r;
  word_t       [    PHV_WORDS-1:0]                word_p2;
  word_t       [    PHV_WORDS-1:0]                udp_word_weighted_p2;
  word_mask_t                                     udp_word_mask_p2;
  word_t       [      NUM_IP4-1:0][TREE_ROWS-1:0] ip4_rows_p2;
  word_t       [    TREE_ROWS-1:0]                udp_rows_p2;
  apply_t                                         apply_p2;
  logic        [      NUM_IP4-1:0]                ip4_in_region_p2;

  // Stage 3
  stage3_t                                        stage3_nxt;
  stage3_t                                        stage3_r;
  word_t       [      NUM_IP4-1:0][          1:0] ip4_pair_p3;
  word_t       [              1:0]                udp_pair_p3;
  word_t       [      NUM_IP4-1:0]                ip4_sum_p3;
  word_t                                          udp_sum_p3;

  // Stage 4
  stage4_t                                        stage4_nxt;
  stage4_t                                        stage4_r;
  logic signed [      NUM_IP4-1:0][LEN_SUM_W-1:0] ip4_len_sum_p4;
  logic signed [    LEN_SUM_W-1:0]                udp_len_sum_p4;
  word_t       [      NUM_IP4-1:0]                ip4_len_emit_p4;
  word_t                                          udp_len_emit_p4;
  logic        [      NUM_IP4-1:0]                ip4_len_only_p4;
  logic                                           len_wrap_p4;
  word_t       [PARTIAL_TERMS-1:0]                partial_word_p4;
  logic        [PARTIAL_TERMS-1:0]                partial_mask_p4;
  word_t       [              1:0]                partial_pair_p4;
  word_t                                          partial_p4;

  // Stage 5
  stage5_t                                        stage5_nxt;
  stage5_t                                        stage5_r;
  word_t       [      NUM_IP4-1:0]                ip4_csum_p5;
  word_t       [  FINAL_TERMS-1:0]                final_word_p5;
  logic        [  FINAL_TERMS-1:0]                final_mask_p5;
  word_t       [              1:0]                final_pair_p5;
  word_t                                          udp_csum_computed_p5;
  word_t                                          udp_csum_p5;
  logic                                           udp_zero_p5;
  patch_t      [  NUM_PATCHES-1:0]                patch_p5;

  // Stage 6
  stage6_t                                        stage6_nxt;
  stage6_t                                        stage6_r;

  assign policy          = i_prog.policy;
  assign slots           = i_prog.slots;

  assign ip4_slot[0]     = policy.ip4a_slot;
  assign ip4_slot[1]     = policy.ip4b_slot;
  assign ip4_len_bit[0]  = policy.ip4a_len;
  assign ip4_len_bit[1]  = policy.ip4b_len;
  assign ip4_csum_bit[0] = policy.ip4a_csum;
  assign ip4_csum_bit[1] = policy.ip4b_csum;

  // Gate the stage clock with the advance
  gdp_clock_gate u_stage_gate (
      .i_clk        (i_clk),
      .i_enable     (i_advance),
      .i_test_enable(i_test_enable),
      .o_gclk       (stage_clk)
  );

  // Read the PHV as big-endian words. Stage 2 uses the top's own stage 2 copy.
  always_comb begin
    for (int unsigned w = 0; w < PHV_WORDS; w++) begin
      word_p1[w] = {i_phv[16*w+:8], i_phv[16*w+8+:8]};
      word_p2[w] = {i_phv_p2[16*w+:8], i_phv_p2[16*w+8+:8]};
    end
  end

  // Find the slots covered by the UDP checksum
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      live_p1[s] = (i_meta.bitmap[slots[s].index] | slots[s].push) & ~slots[s].pop;
      region_slot_p1[s] = live_p1[s] & (SLOT_W'(s) >= policy.udp_slot);
    end
  end

  // Mark where covered slots start and end
  always_comb begin
    start_mark_p1 = '0;
    end_mark_p1   = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (region_slot_p1[s]) begin
        start_mark_p1 = start_mark_p1 | word_onehot(slot_start(slots[s].base[PHV_ADDR_W-1:1]));
        end_mark_p1 = end_mark_p1 |
            word_onehot(slot_end(slots[s].base[PHV_ADDR_W-1:1], slots[s].len_m1[5:1]));
      end
    end
  end

  // Locate the IPv4 headers and their old lengths
  always_comb begin
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      ip4_start_p1[k] = slot_start(slots[ip4_slot[k]].base[PHV_ADDR_W-1:1]);
      ip4_end_p1[k] =
          slot_end(slots[ip4_slot[k]].base[PHV_ADDR_W-1:1], slots[ip4_slot[k]].len_m1[5:1]);
      ip4_above_udp_p1[k] = (ip4_slot[k] >= policy.udp_slot);
      ip4_len_old_p1[k] = word_p1[ip4_start_p1[k][WORD_ADDR_W-1:0]+IP4_LEN_WORD];
      ip4_mask_p1[k] = words_from(ip4_start_p1[k]) & ~words_from(ip4_end_p1[k]) & ~word_onehot(
          ip4_start_p1[k] + END_W'(IP4_LEN_WORD)) & ~word_onehot(
          ip4_start_p1[k] + END_W'(IP4_CSUM_WORD));
    end
  end

  assign udp_start_p1   = slot_start(slots[policy.udp_slot].base[PHV_ADDR_W-1:1]);
  assign udp_len_old_p1 = word_p1[udp_start_p1[WORD_ADDR_W-1:0]+UDP_LEN_WORD];

  // Build the pseudo-header address range
  always_comb begin
    if (policy.ph_ipv6) begin
      ph_first_p1 = slot_start(slots[policy.ph_slot].base[PHV_ADDR_W-1:1]) + END_W'(PH6_FIRST_WORD);
      ph_last_p1 = ph_first_p1 + END_W'(PH6_WORDS);
    end else begin
      ph_first_p1 = slot_start(slots[policy.ph_slot].base[PHV_ADDR_W-1:1]) + END_W'(PH4_FIRST_WORD);
      ph_last_p1 = ph_first_p1 + END_W'(PH4_WORDS);
    end
    ph_mask_p1 = words_from(ph_first_p1) & ~words_from(ph_last_p1);
  end

  // Drop the words this unit rewrites, which are added back later with their new values
  always_comb begin
    region_skip_p1 = word_onehot(udp_start_p1 + END_W'(UDP_LEN_WORD)) |
        word_onehot(udp_start_p1 + END_W'(UDP_CSUM_WORD));
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      if (ip4_above_udp_p1[k] && ip4_len_bit[k]) begin
        region_skip_p1 = region_skip_p1 | word_onehot(ip4_start_p1[k] + END_W'(IP4_LEN_WORD));
      end
      if (ip4_above_udp_p1[k] && ip4_csum_bit[k]) begin
        region_skip_p1 = region_skip_p1 | word_onehot(ip4_start_p1[k] + END_W'(IP4_CSUM_WORD));
      end
    end
    region_mask_p1 = prefix_xor(start_mark_p1 ^ end_mark_p1) & ~region_skip_p1;
  end

  // Fold the received checksum and covered sum
  assign csum_base_p1 = ones_add(~i_meta.l4_csum, ~i_meta.l4_sum);

  // Load stage 2
  always_comb begin
    stage2_nxt.ip4_mask = ip4_mask_p1;
    stage2_nxt.ph_mask = ph_mask_p1;
    stage2_nxt.region_mask = region_mask_p1;
    stage2_nxt.ip4_slot = ip4_slot;
    stage2_nxt.ip4_len_bit = ip4_len_bit;
    stage2_nxt.ip4_csum_bit = ip4_csum_bit;
    stage2_nxt.ip4_above_udp = ip4_above_udp_p1;
    stage2_nxt.udp_slot = policy.udp_slot;
    stage2_nxt.ph_slot = policy.ph_slot;
    stage2_nxt.udp_len_bit = policy.udp_len;
    stage2_nxt.udp_csum_bit = policy.udp_csum;
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      stage2_nxt.packet.ip4_word[k] = ip4_start_p1[k][WORD_ADDR_W-1:0];
      stage2_nxt.packet.ip4_len_old[k] = (k < IP4_SUMS) ? ip4_len_old_p1[k] : udp_len_old_p1;
    end
    stage2_nxt.packet.udp_word = udp_start_p1[WORD_ADDR_W-1:0];
    stage2_nxt.packet.udp_len_old = udp_len_old_p1;
    stage2_nxt.packet.ph_ipv6 = policy.ph_ipv6;
    stage2_nxt.packet.tunnel = policy.tunnel;
    stage2_nxt.packet.csum_base = csum_base_p1;
    stage2_nxt.packet.c_zero = (i_meta.l4_csum == '0);
  end

  always_ff @(posedge stage_clk) begin
    stage2_r <= stage2_nxt;
  end

  // Decide which updates apply
  always_comb begin
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      apply_p2.ip4_len[k]  = i_emitted_p2[stage2_r.ip4_slot[k]] & stage2_r.ip4_len_bit[k];
      apply_p2.ip4_csum[k] = i_emitted_p2[stage2_r.ip4_slot[k]] & stage2_r.ip4_csum_bit[k];
      ip4_in_region_p2[k]  = i_emitted_p2[stage2_r.ip4_slot[k]] & stage2_r.ip4_above_udp[k];
    end
    apply_p2.udp_len = i_emitted_p2[stage2_r.udp_slot] & stage2_r.udp_len_bit;
    apply_p2.udp_csum = i_emitted_p2[stage2_r.udp_slot] & i_emitted_p2[stage2_r.ph_slot]
        & stage2_r.udp_csum_bit;
  end

  // Count pseudo-header words that also sit in a covered slot twice
  always_comb begin
    for (int unsigned w = 0; w < PHV_WORDS; w++) begin
      if (stage2_r.ph_mask[w] && stage2_r.region_mask[w]) begin
        udp_word_weighted_p2[w] = rotate_left(word_p2[w]);
      end else begin
        udp_word_weighted_p2[w] = word_p2[w];
      end
    end
    udp_word_mask_p2 = stage2_r.ph_mask | stage2_r.region_mask;
  end

  // Compress the three masked sums
  // An IPv4 slot without its own sum takes the UDP rows rather than zero, so the sums of
  // stages 4 and 5 keep the inputs and depth they have in the full unit.
  for (genvar k = 0; k < NUM_IP4; k++) begin : g_ip4_sum
    if (k < IP4_SUMS) begin : g_own
      gdp_masked_sum #(
          .NUM_IN (PHV_WORDS),
          .NUM_OUT(TREE_ROWS),
          .WORD_W (WORD_W)
      ) u_ip4_sum (
          .i_word(word_p2),
          .i_mask(stage2_r.ip4_mask[k]),
          .o_row (ip4_rows_p2[k])
      );
    end else begin : g_udp
      assign ip4_rows_p2[k] = udp_rows_p2;
    end
  end

  gdp_masked_sum #(
      .NUM_IN (PHV_WORDS),
      .NUM_OUT(TREE_ROWS),
      .WORD_W (WORD_W)
  ) u_udp_sum (
      .i_word(udp_word_weighted_p2),
      .i_mask(udp_word_mask_p2),
      .o_row (udp_rows_p2)
  );

  // Load stage 3
  always_comb begin
    stage3_nxt.ip4_rows = ip4_rows_p2;
    stage3_nxt.udp_rows = udp_rows_p2;
    stage3_nxt.apply = apply_p2;
    stage3_nxt.ip4_in_region = ip4_in_region_p2;
    stage3_nxt.packet = stage2_r.packet;
  end

  always_ff @(posedge stage_clk) begin
    stage3_r <= stage3_nxt;
  end

  // Finish the sums with an end-around carry add
  for (genvar k = 0; k < NUM_IP4; k++) begin : g_ip4_pair
    gdp_masked_sum #(
        .NUM_IN (TREE_ROWS),
        .NUM_OUT(2),
        .WORD_W (WORD_W)
    ) u_ip4_pair (
        .i_word(stage3_r.ip4_rows[k]),
        .i_mask('1),
        .o_row (ip4_pair_p3[k])
    );

    assign ip4_sum_p3[k] = ones_add(ip4_pair_p3[k][0], ip4_pair_p3[k][1]);
  end

  gdp_masked_sum #(
      .NUM_IN (TREE_ROWS),
      .NUM_OUT(2),
      .WORD_W (WORD_W)
  ) u_udp_pair (
      .i_word(stage3_r.udp_rows),
      .i_mask('1),
      .o_row (udp_pair_p3)
  );

  assign udp_sum_p3 = ones_add(udp_pair_p3[0], udp_pair_p3[1]);

  // Load stage 4
  always_comb begin
    stage4_nxt.ip4_sum = ip4_sum_p3;
    stage4_nxt.udp_sum = udp_sum_p3;
    stage4_nxt.apply = stage3_r.apply;
    stage4_nxt.ip4_in_region = stage3_r.ip4_in_region;
    stage4_nxt.packet = stage3_r.packet;
  end

  always_ff @(posedge stage_clk) begin
    stage4_r <= stage4_nxt;
  end

  // Add the growth to the old lengths
  always_comb begin
    ip4_len_sum_p4[0] = $signed({2'b00, stage4_r.packet.ip4_len_old[0]}) +
        LEN_SUM_W'(i_growth_ip4a);
    ip4_len_sum_p4[1] = $signed({2'b00, stage4_r.packet.ip4_len_old[1]}) +
        LEN_SUM_W'(i_growth_ip4b);
    udp_len_sum_p4 = $signed({2'b00, stage4_r.packet.udp_len_old}) + LEN_SUM_W'(i_growth_udp);
  end

  // Pick the emitted lengths and flag a wrap
  always_comb begin
    len_wrap_p4 = 1'b0;
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      if (stage4_r.apply.ip4_len[k]) begin
        ip4_len_emit_p4[k] = ip4_len_sum_p4[k][WORD_W-1:0];
        len_wrap_p4 = len_wrap_p4 | (ip4_len_sum_p4[k][LEN_SUM_W-1:WORD_W] != '0);
      end else begin
        ip4_len_emit_p4[k] = stage4_r.packet.ip4_len_old[k];
      end
    end
    if (stage4_r.apply.udp_len) begin
      udp_len_emit_p4 = udp_len_sum_p4[WORD_W-1:0];
      len_wrap_p4 = len_wrap_p4 | (udp_len_sum_p4[LEN_SUM_W-1:WORD_W] != '0);
    end else begin
      udp_len_emit_p4 = stage4_r.packet.udp_len_old;
    end
  end

  // Gather the UDP terms that do not wait for the growth
  // A covered IPv4 header with both fields rewritten sums to zero, so its new length and
  // checksum together add the complement of the rest of the header. With only CSUM set, the
  // old length stays in the sum and the new checksum adds the complement of both.
  always_comb begin
    partial_word_p4[0]   = stage4_r.packet.csum_base;
    partial_word_p4[1]   = stage4_r.udp_sum;
    partial_word_p4[2]   = UDP_PROTOCOL;
    partial_mask_p4[2:0] = 3'b111;
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      partial_word_p4[3+2*k] = ~stage4_r.ip4_sum[k];
      partial_word_p4[4+2*k] = ~stage4_r.packet.ip4_len_old[k];
      partial_mask_p4[3+2*k] = stage4_r.ip4_in_region[k] & stage4_r.apply.ip4_csum[k];
      partial_mask_p4[4+2*k] = stage4_r.ip4_in_region[k] & stage4_r.apply.ip4_csum[k]
          & ~stage4_r.apply.ip4_len[k];
      ip4_len_only_p4[k] = stage4_r.ip4_in_region[k] & stage4_r.apply.ip4_len[k]
          & ~stage4_r.apply.ip4_csum[k];
    end
  end

  gdp_masked_sum #(
      .NUM_IN (PARTIAL_TERMS),
      .NUM_OUT(2),
      .WORD_W (WORD_W)
  ) u_partial_sum (
      .i_word(partial_word_p4),
      .i_mask(partial_mask_p4),
      .o_row (partial_pair_p4)
  );

  assign partial_p4 = ones_add(partial_pair_p4[0], partial_pair_p4[1]);

  // Load stage 5
  always_comb begin
    stage5_nxt.ip4_sum = stage4_r.ip4_sum;
    stage5_nxt.ip4_len_emit = ip4_len_emit_p4;
    stage5_nxt.ip4_len_only = ip4_len_only_p4;
    stage5_nxt.udp_len_emit = udp_len_emit_p4;
    stage5_nxt.apply = stage4_r.apply;
    stage5_nxt.ip4_word = stage4_r.packet.ip4_word;
    stage5_nxt.udp_word = stage4_r.packet.udp_word;
    stage5_nxt.ph_ipv6 = stage4_r.packet.ph_ipv6;
    stage5_nxt.tunnel = stage4_r.packet.tunnel;
    stage5_nxt.c_zero = stage4_r.packet.c_zero;
    stage5_nxt.partial = partial_p4;
    stage5_nxt.len_wrap = len_wrap_p4;
  end

  always_ff @(posedge stage_clk) begin
    stage5_r <= stage5_nxt;
  end

  // Compute the IPv4 header checksums
  always_comb begin
    for (int unsigned k = 0; k < NUM_IP4; k++) begin
      ip4_csum_p5[k] = ~ones_add(stage5_r.ip4_sum[k], stage5_r.ip4_len_emit[k]);
    end
  end

  // Add the UDP length twice, once for the pseudo-header and once for the header
  always_comb begin
    final_word_p5[0] = stage5_r.partial;
    final_word_p5[1] = rotate_left(stage5_r.udp_len_emit);
    final_word_p5[2] = stage5_r.ip4_len_emit[0];
    final_word_p5[3] = stage5_r.ip4_len_emit[1];
    final_mask_p5 = {stage5_r.ip4_len_only, 2'b11};
  end

  gdp_masked_sum #(
      .NUM_IN (FINAL_TERMS),
      .NUM_OUT(2),
      .WORD_W (WORD_W)
  ) u_final_sum (
      .i_word(final_word_p5),
      .i_mask(final_mask_p5),
      .o_row (final_pair_p5)
  );

  assign udp_csum_computed_p5 = ~ones_add(final_pair_p5[0], final_pair_p5[1]);

  // Apply the zero rules
  always_comb begin
    udp_zero_p5 = 1'b0;
    if (stage5_r.c_zero) begin
      if (stage5_r.ph_ipv6 && !stage5_r.tunnel) begin
        udp_csum_p5 = 16'hFFFF;
        udp_zero_p5 = stage5_r.apply.udp_csum;
      end else begin
        udp_csum_p5 = 16'h0000;
      end
    end else if (udp_csum_computed_p5 == 16'h0000) begin
      udp_csum_p5 = 16'hFFFF;
    end else begin
      udp_csum_p5 = udp_csum_computed_p5;
    end
  end

  // Assemble the patches
  always_comb begin
    patch_p5[PATCH_IP4A_LEN].en = stage5_r.apply.ip4_len[0];
    patch_p5[PATCH_IP4A_LEN].word = stage5_r.ip4_word[0] + IP4_LEN_WORD;
    patch_p5[PATCH_IP4A_LEN].value = stage5_r.ip4_len_emit[0];

    patch_p5[PATCH_IP4A_CSUM].en = stage5_r.apply.ip4_csum[0];
    patch_p5[PATCH_IP4A_CSUM].word = stage5_r.ip4_word[0] + IP4_CSUM_WORD;
    patch_p5[PATCH_IP4A_CSUM].value = ip4_csum_p5[0];

    patch_p5[PATCH_IP4B_LEN].en = stage5_r.apply.ip4_len[1];
    patch_p5[PATCH_IP4B_LEN].word = stage5_r.ip4_word[1] + IP4_LEN_WORD;
    patch_p5[PATCH_IP4B_LEN].value = stage5_r.ip4_len_emit[1];

    patch_p5[PATCH_IP4B_CSUM].en = stage5_r.apply.ip4_csum[1];
    patch_p5[PATCH_IP4B_CSUM].word = stage5_r.ip4_word[1] + IP4_CSUM_WORD;
    patch_p5[PATCH_IP4B_CSUM].value = ip4_csum_p5[1];

    patch_p5[PATCH_UDP_LEN].en = stage5_r.apply.udp_len;
    patch_p5[PATCH_UDP_LEN].word = stage5_r.udp_word + UDP_LEN_WORD;
    patch_p5[PATCH_UDP_LEN].value = stage5_r.udp_len_emit;

    patch_p5[PATCH_UDP_CSUM].en = stage5_r.apply.udp_csum;
    patch_p5[PATCH_UDP_CSUM].word = stage5_r.udp_word + UDP_CSUM_WORD;
    patch_p5[PATCH_UDP_CSUM].value = udp_csum_p5;
  end

  // Load stage 6
  always_comb begin
    stage6_nxt.patch = patch_p5;
    stage6_nxt.udp_zero = udp_zero_p5;
    stage6_nxt.len_wrap = stage5_r.len_wrap;
  end

  always_ff @(posedge stage_clk) begin
    stage6_r <= stage6_nxt;
  end

  assign o_patch    = stage6_r.patch;
  assign o_udp_zero = stage6_r.udp_zero;
  assign o_len_wrap = stage6_r.len_wrap;

  // Assertions
`ifndef SYNTHESIS
  // The unit has no reset, so the check holds for any register contents and is never disabled.
  property p_udp_zero_allowed;
    @(posedge i_clk) udp_csum_p5 == 16'h0000 |->
      stage5_r.c_zero && !(stage5_r.ph_ipv6 && !stage5_r.tunnel);
  endproperty

  a_udp_zero_allowed :
  assert property (p_udp_zero_allowed);
`endif

endmodule
