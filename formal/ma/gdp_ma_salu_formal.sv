// Stateful ALU proof harness

module gdp_ma_salu_formal
  import gdp_pkg::PHV_W;
  import gdp_ma_pkg::*;
(
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_test_enable,
    input logic                                           i_advance,
    input slot_t                                          i_new_slot,
    input logic        [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] i_reg_hash,
    input logic        [     DATA_W-1:0]                  i_action_data,
    input salu_instr_t [ NUM_ARRAYS-1:0]                  i_instr,
    input logic                                           i_instr_apply,
    input logic        [      PHV_W-1:0]                  i_sel_phv,
    input ra_req_t                                        i_ra_req,
    input logic                                           i_clear,
    input logic        [ARRAY_IDX_W-1:0]                  i_track,
    input logic        [     WORD_W-1:0]                  i_other_data
);

  logic                                           started_r = 1'b0;
  logic                                           checking;

  // Slots
  slot_t       [     LAST_CYC:0]                  slot_r;
  logic        [     LAST_CYC:0]                  slot_valid;
  logic        [     LAST_CYC:0]                  slot_reg;
  logic        [     LAST_CYC:0]                  slot_unknown;
  logic                                           reg_in_flight;
  logic                                           reg_sampled;
  logic                                           read_8;
  logic                                           clearing_r;

  // Inputs one cycle back
  logic        [ARRAY_IDX_W-1:0]                  track_r;
  logic                                           stall_6_r;
  logic                                           reg_held_r;
  salu_instr_t [ NUM_ARRAYS-1:0]                  instr_r;
  logic                                           instr_apply_r;
  logic        [     DATA_W-1:0]                  action_data_r;
  logic        [      PHV_W-1:0]                  sel_phv_r;
  ra_req_t                                        ra_req_r;

  // Sequential model of the tracked word
  logic                                           o_ra_arrived;
  logic        [ NUM_ARRAYS-1:0][     WORD_W-1:0] o_word;
  logic        [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_hash;
  logic        [ NUM_ARRAYS-1:0]                  o_active_7;
  logic        [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_7;
  salu_instr_t [ NUM_ARRAYS-1:0]                  o_instr_7;
  logic        [ NUM_ARRAYS-1:0][     HALF_W-1:0] o_operand_7;
  logic        [ NUM_ARRAYS-1:0]                  o_hit_7;
  logic        [ NUM_ARRAYS-1:0]                  o_active_8;
  logic        [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_8;
  logic        [ NUM_ARRAYS-1:0]                  o_out_check;
  logic        [ NUM_ARRAYS-1:0][     HALF_W-1:0] o_out;
  logic        [ NUM_ARRAYS-1:0]                  o_read_check;
  logic        [ NUM_ARRAYS-1:0][     WORD_W-1:0] o_read_word;

  logic                                           o_ra_done;
  logic        [     WORD_W-1:0]                  o_ra_rdata;
  logic                                           o_clearing;
  logic        [ NUM_ARRAYS-1:0][     HALF_W-1:0] o_salu_out;

  gdp_ma_salu u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_advance    (i_advance),
      .i_slot       (slot_r),
      .i_reg_hash   (i_reg_hash),
      .i_action_data(i_action_data),
      .i_instr      (i_instr),
      .i_instr_apply(i_instr_apply),
      .i_sel_phv    (i_sel_phv),
      .i_ra_req     (i_ra_req),
      .o_ra_done    (o_ra_done),
      .o_ra_rdata   (o_ra_rdata),
      .i_clear      (i_clear),
      .o_clearing   (o_clearing),
      .o_salu_out   (o_salu_out)
  );

  gdp_ma_salu_track #(
      .NUM_WORDS(1)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_advance    (i_advance),
      .i_slot       (slot_r),
      .i_reg_hash   (i_reg_hash),
      .i_action_data(i_action_data),
      .i_instr      (i_instr),
      .i_instr_apply(i_instr_apply),
      .i_sel_phv    (i_sel_phv),
      .i_ra_req     (i_ra_req),
      .i_clearing   (o_clearing),
      .i_track      (i_track),
      .*
  );

  // Shift the slots the way the ingress does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (i_advance) begin
      slot_r <= {slot_r[LAST_CYC-1:0], i_new_slot};
    end
  end

  always_comb begin
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      slot_valid[cycle] = slot_r[cycle].valid;
      slot_reg[cycle] = slot_r[cycle].valid && (slot_r[cycle].kind != SLOT_PHV);
      slot_unknown[cycle] = slot_r[cycle].valid && (slot_r[cycle].kind == 2'd3);
    end
  end

  assign reg_in_flight = |slot_reg;
  assign read_8 = slot_r[CYC_WRITE_BACK].valid && (slot_r[CYC_WRITE_BACK].kind == SLOT_REG_READ);
  assign reg_sampled = slot_reg[CYC_ARRAY_READ] || slot_reg[CYC_UPDATE];

  // Remember the inputs of the last cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    track_r <= i_track;
    stall_6_r <= slot_r[CYC_ARRAY_READ].valid && (slot_r[CYC_ARRAY_READ].kind == SLOT_PHV) &&
        !i_advance;
    reg_held_r <= reg_sampled;
    instr_r <= i_instr;
    instr_apply_r <= i_instr_apply;
    action_data_r <= i_action_data;
    sel_phv_r <= i_sel_phv;
    ra_req_r <= i_ra_req;
    clearing_r <= i_rst_n && o_clearing;
  end

`ifdef GDP_FORMAL_IDLE
  assign checking = i_rst_n;
`else
  assign checking = started_r && i_rst_n;
`endif

  // Start in reset with scan off and track one index for the whole run. The idle and cover
  // tasks start after a sweep with nothing in flight instead, because the sweep lasts 512 cycles.
  always_ff @(posedge i_clk) begin
`ifdef GDP_FORMAL_IDLE
    if (!started_r) begin
      m_idle_start :
      assume (slot_r == '0 && !u_dut.clearing_r && !o_ra_arrived && !o_ra_done &&
                             u_dut.active_7_r == '0 && u_dut.result_active_r == '0);
    end
    m_no_reset : assume (i_rst_n);
`else
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
`endif
    m_scan_off : assume (!i_test_enable);
    if (started_r) begin
      m_track_fixed : assume (i_track == track_r);
    end
  end

  // Admit a legal slot, at most one register access in flight, and CLEAR only when idle
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      m_slot_kind : assume (!i_new_slot.valid || i_new_slot.kind != 2'd3);
      m_slot_gap : assume (!i_new_slot.valid || (!slot_r[CYC_ADMIT].valid && !o_clearing));
      m_one_access : assume (!(i_new_slot.valid && i_new_slot.kind != SLOT_PHV && reg_in_flight));
      m_clear_idle : assume (!i_clear || (slot_valid == '0 && started_r && !clearing_r));
    end
  end

  // Hold the sources while the unit samples them
  always_ff @(posedge i_clk) begin
    if (i_rst_n && stall_6_r) begin
      m_instr_held : assume (i_instr == instr_r && i_instr_apply == instr_apply_r);
      m_data_held : assume (i_action_data == action_data_r && i_sel_phv == sel_phv_r);
    end
    if (i_rst_n && reg_held_r && reg_sampled) begin
      m_request_held : assume (i_ra_req == ra_req_r);
    end
  end

  // Check the answer to a register access, and the slot rules for induction
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_slot_gap : assert ((slot_valid & (slot_valid >> 1)) == '0);
      a_one_access : assert ($countones(slot_reg) <= 1);
      a_slot_kind : assert (slot_unknown == '0);
      a_ra_done : assert (o_ra_done == o_ra_arrived);
      a_ra_arrived : assert (!o_ra_arrived || slot_reg[CYC_WRITE_BACK]);
      a_request_window : assert (!slot_reg[CYC_UPDATE] || reg_held_r);
      a_access_one_array : assert (!slot_reg[CYC_WRITE_BACK] || !(&o_active_8));
    end
  end

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_model
    logic              hit_7;
    logic              write_pending;
    logic [WORD_W-1:0] model_word;
    logic [WORD_W-1:0] array_word;
    logic [       1:0] advances_r;
    logic              stalled_r;
    logic              back_to_back;

`ifdef GDP_FORMAL_IDLE
    // Start the model from whatever the array holds
    always_ff @(posedge i_clk) begin
      if (!started_r) begin
        m_model_start : assume (model_word == array_word);
      end
    end
`endif

    assign hit_7 = o_hit_7[array];
    assign model_word = o_word[array];
    assign array_word = u_dut.g_array[array].u_array.word_r;

    // Check the output, and the array word unless its write back is still due
    assign write_pending = slot_r[CYC_WRITE_BACK].valid && o_active_8[array] &&
        (o_index_8[array] == i_track);

    always_ff @(posedge i_clk) begin
      if (checking) begin
        a_ra_rdata : assert (!(read_8 && o_read_check[array]) || o_ra_rdata == o_read_word[array]);
        a_salu_out :
        assert (!(slot_r[CYC_WRITE_BACK].valid &&
                               slot_r[CYC_WRITE_BACK].kind == SLOT_PHV && o_out_check[array]) ||
                             o_salu_out[array] == o_out[array]);
        a_word : assert (o_clearing || write_pending || array_word == model_word);
      end
    end

    // Check the induction lemmas
    always_ff @(posedge i_clk) begin
      if (checking) begin
        a_hash :
        assert (!(slot_valid[CYC_ACTION_READ] || slot_valid[CYC_ARRAY_READ]) ||
                         u_dut.g_array[array].hash_r == o_hash[array]);
        a_active_7 :
        assert (u_dut.active_7_r[array] == (slot_valid[CYC_UPDATE] && o_active_7[array]));
        a_stage_7 :
        assert (!(slot_valid[CYC_UPDATE] && o_active_7[array]) ||
                            (u_dut.g_array[array].index_r == o_index_7[array] &&
                             u_dut.g_array[array].operand_r == o_operand_7[array] &&
                             u_dut.g_array[array].cond_r == o_instr_7[array].cond &&
                             u_dut.g_array[array].out_sel_r == o_instr_7[array].out_sel &&
                             u_dut.g_array[array].lo_true_r == o_instr_7[array].lo_true &&
                             u_dut.g_array[array].lo_false_r == o_instr_7[array].lo_false &&
                             u_dut.g_array[array].hi_true_r == o_instr_7[array].hi_true &&
                             u_dut.g_array[array].hi_false_r == o_instr_7[array].hi_false));
        a_old_word :
        assert (!(slot_valid[CYC_UPDATE] && hit_7) || u_dut.old_word[array] == model_word);
        a_access_array :
        assert (!slot_reg[CYC_UPDATE] || o_active_7[array] == (i_ra_req.array == 1'(array)));
        a_read_active : assert (!(read_8 && o_read_check[array]) || o_active_8[array]);
        a_result_active :
        assert (u_dut.result_active_r[array] == (slot_valid[CYC_WRITE_BACK] && o_active_8[array]));
        a_result_index :
        assert (!u_dut.result_active_r[array] ||
                                 u_dut.g_array[array].result_index_r == o_index_8[array]);
        a_result_word : assert (!write_pending || u_dut.g_array[array].result_word_r == model_word);
      end
      if (checking && u_dut.clearing_r) begin
        a_sweep_idle : assert (slot_valid == '0);
        a_sweep_word : assert (u_dut.clear_index_r <= i_track || array_word == '0);
        a_sweep_model : assert (model_word == '0);
      end
    end

    // Count advances since the last slot on the tracked word left cycle 7
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        advances_r <= '1;
        stalled_r  <= 1'b0;
      end else if (i_advance && slot_r[CYC_UPDATE].valid && hit_7) begin
        advances_r <= '0;
        stalled_r  <= 1'b0;
      end else begin
        if (i_advance && advances_r != '1) begin
          advances_r <= advances_r + 1'b1;
        end
        if (!i_advance) begin
          stalled_r <= 1'b1;
        end
      end
    end

    assign back_to_back = i_advance && slot_r[CYC_UPDATE].valid && hit_7 && (advances_r == 2'd1);

    // Reach back-to-back slots on one word, with a stall between them or forwarded
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_back_to_back_stall :
        cover (back_to_back && stalled_r &&
                                      slot_r[CYC_UPDATE].kind == SLOT_PHV && model_word != '0);
        c_read_after_update :
        cover (o_ra_arrived && o_read_check[array] && o_read_word[array] != '0);
        c_forward :
        cover (back_to_back && slot_r[CYC_UPDATE].kind == SLOT_PHV &&
                           u_dut.g_array[array].forward_r);
      end
    end
  end

endmodule
