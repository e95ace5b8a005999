// Match-action key and hashes

module gdp_ma_key
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Pipeline
    input logic                              i_advance,
    // Only the key and hash cycles and the key fields of a bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input gdp_ma_pkg::slot_t [   LAST_CYC:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [    PHV_W-1:0] i_phv,
    /* verilator lint_off UNUSEDSIGNAL */
    input ma_cfg_t           [NUM_BANKS-1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Key and indices
    output logic [     KEY_W-1:0]                  o_match_key,
    output logic [  NUM_WAYS-1:0][  ROW_IDX_W-1:0] o_row_hash,
    output logic [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_reg_hash
);

  localparam int unsigned KEY_WORD_W = KEY_W / NUM_KEY_WORDS;
  localparam int unsigned KEY_WORD_BYTES = KEY_WORD_W / 8;
  localparam int unsigned NUM_SELECTS = 2 ** CONT_W;
  localparam int unsigned HASH_W = ARRAY_IDX_W;

  // Key bits that feed each hash bit
  typedef logic [HASH_W-1:0][KEY_W-1:0] hash_matrix_t;

  // Run the CRC over the key symbolically, key byte 0 and its top bit first, so that each state
  // bit holds the set of key bits whose XOR it is
  function automatic hash_matrix_t hash_matrix(input logic [HASH_W-1:0] poly,
                                               input int unsigned width);
    hash_matrix_t             state;
    logic         [KEY_W-1:0] feedback;
    state = '0;
    for (int key_bit = KEY_W - 1; key_bit >= 0; key_bit--) begin
      feedback = state[width-1];
      feedback[key_bit] = ~feedback[key_bit];
      for (int unsigned out = HASH_W - 1; out > 0; out--) begin
        state[out] = state[out-1];
      end
      state[0] = '0;
      for (int unsigned out = 0; out < width; out++) begin
        if (poly[out]) begin
          state[out] = state[out] ^ feedback;
        end
      end
    end
    for (int unsigned out = width; out < HASH_W; out++) begin
      state[out] = '0;
    end
    return state;
  endfunction

  localparam hash_matrix_t [NUM_WAYS-1:0] ROW_MATRIX = {
    hash_matrix(HASH_W'(ROW_POLY_B), ROW_IDX_W), hash_matrix(HASH_W'(ROW_POLY_A), ROW_IDX_W)
  };
  localparam hash_matrix_t [NUM_ARRAYS-1:0] REG_MATRIX = {
    hash_matrix(REG_POLY_1, ARRAY_IDX_W), hash_matrix(REG_POLY_0, ARRAY_IDX_W)
  };

  // Container selects
  logic [NUM_KEY_WORDS-1:0][     CONT_W-1:0] key_sel;
  logic [        KEY_W-1:0]                  match_mask;
  logic [        KEY_W-1:0]                  reg_mask;
  logic [  NUM_SELECTS-1:0][ KEY_WORD_W-1:0] container;
  logic [NUM_KEY_WORDS-1:0][ KEY_WORD_W-1:0] key_words;
  logic [        KEY_W-1:0]                  key;

  // Masked keys, loaded as the slot moves from cycle 1 to 2
  logic                                      key_load;
  logic                                      key_clk;
  logic [        KEY_W-1:0]                  match_key_r;
  logic [        KEY_W-1:0]                  reg_key_r;

  // Hashes, loaded with the match key as the slot moves from cycle 2 to 3
  logic                                      hash_load;
  logic                                      hash_clk;
  logic [     NUM_WAYS-1:0][  ROW_IDX_W-1:0] row_hash_nxt;
  logic [   NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] reg_hash_nxt;
  logic [        KEY_W-1:0]                  match_key_out_r;
  logic [     NUM_WAYS-1:0][  ROW_IDX_W-1:0] row_hash_r;
  logic [   NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] reg_hash_r;

  // Lay out the containers, first byte on top
  for (genvar number = 0; number < NUM_SELECTS; number++) begin : g_container
    if (number < NUM_CONTAINERS) begin : g_phv
      localparam int unsigned BYTES = container_bytes(number);
      localparam int unsigned FIRST = container_first_byte(number);

      for (genvar position = 0; position < KEY_WORD_BYTES; position++) begin : g_byte
        if (position < BYTES) begin : g_used
          assign container[number][8*position+:8] = i_phv[8*(FIRST+BYTES-1-position)+:8];
        end else begin : g_zero
          assign container[number][8*position+:8] = '0;
        end
      end
    end else begin : g_none
      assign container[number] = '0;
    end
  end

  // Select the key words, word 0 on top
  assign key_sel    = i_cfg[i_slot[CYC_KEY].bank].key_sel;
  assign match_mask = i_cfg[i_slot[CYC_KEY].bank].match_mask;
  assign reg_mask   = i_cfg[i_slot[CYC_KEY].bank].reg_mask;

  always_comb begin
    for (int unsigned word = 0; word < NUM_KEY_WORDS; word++) begin
      key_words[NUM_KEY_WORDS-1-word] = container[key_sel[word]];
    end
  end

  assign key = key_words;

  // Mask the key
  assign key_load = i_advance & i_slot[CYC_KEY].apply;

  gdp_clock_gate u_key_gate (
      .i_clk        (i_clk),
      .i_enable     (key_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (key_clk)
  );

  always_ff @(posedge key_clk) begin
    match_key_r <= key & match_mask;
    reg_key_r   <= key & reg_mask;
  end

  // Hash the masked keys
  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned out = 0; out < ROW_IDX_W; out++) begin
        row_hash_nxt[way][out] = ^(match_key_r & ROW_MATRIX[way][out]);
      end
    end
    for (int unsigned array = 0; array < NUM_ARRAYS; array++) begin
      for (int unsigned out = 0; out < ARRAY_IDX_W; out++) begin
        reg_hash_nxt[array][out] = ^(reg_key_r & REG_MATRIX[array][out]);
      end
    end
  end

  assign hash_load = i_advance & i_slot[CYC_HASH].apply;

  gdp_clock_gate u_hash_gate (
      .i_clk        (i_clk),
      .i_enable     (hash_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (hash_clk)
  );

  always_ff @(posedge hash_clk) begin
    match_key_out_r <= match_key_r;
    row_hash_r      <= row_hash_nxt;
    reg_hash_r      <= reg_hash_nxt;
  end

  assign o_match_key = match_key_out_r;
  assign o_row_hash  = row_hash_r;
  assign o_reg_hash  = reg_hash_r;

  // Assertions
`ifndef SYNTHESIS
  property p_apply_is_phv(int unsigned cycle);
    @(posedge i_clk) disable iff (!i_rst_n)
      i_slot[cycle].apply |-> i_slot[cycle].valid && (i_slot[cycle].kind == SLOT_PHV);
  endproperty

  // Each stage register is overwritten no sooner than two cycles after its load
  property p_slots_apart(int unsigned cycle);
    @(posedge i_clk) disable iff (!i_rst_n) i_slot[cycle].valid |-> !i_slot[cycle+1].valid;
  endproperty

  // verilog_format: off
  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_advance, i_slot[CYC_KEY].apply, i_slot[CYC_HASH].apply});
  endproperty
  // verilog_format: on

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_apply_is_phv_key :
  assume property (p_apply_is_phv(CYC_KEY));
  a_apply_is_phv_hash :
  assume property (p_apply_is_phv(CYC_HASH));
  a_slots_apart_key :
  assume property (p_slots_apart(CYC_KEY));
  a_slots_apart_hash :
  assume property (p_slots_apart(CYC_HASH));
  a_control_known :
  assume property (p_control_known);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
