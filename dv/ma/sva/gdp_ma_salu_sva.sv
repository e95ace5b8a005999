// Stateful ALU concurrent assertions

module gdp_ma_salu_sva
  import gdp_pkg::PHV_W;
  import gdp_ma_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_advance,
    input slot_t       [    LAST_CYC:0]                  i_slot,
    input logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] i_reg_hash,
    input logic        [    DATA_W-1:0]                  i_action_data,
    input salu_instr_t [NUM_ARRAYS-1:0]                  i_instr,
    input logic                                          i_instr_apply,
    input logic        [     PHV_W-1:0]                  i_sel_phv,
    input ra_req_t                                       i_ra_req,
    input logic                                          i_clearing,
    input logic                                          i_ra_done,
    input logic        [    WORD_W-1:0]                  i_ra_rdata,
    input logic        [NUM_ARRAYS-1:0][     HALF_W-1:0] i_salu_out
);

  logic        [    LAST_CYC:0]                  slot_valid;
  logic        [    LAST_CYC:0]                  slot_reg;
  logic                                          reg_read_8;
  logic                                          phv_8;

  logic                                          o_ra_arrived;
  logic        [NUM_ARRAYS-1:0][     WORD_W-1:0] o_word;
  logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_hash;
  logic        [NUM_ARRAYS-1:0]                  o_active_7;
  logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_7;
  salu_instr_t [NUM_ARRAYS-1:0]                  o_instr_7;
  logic        [NUM_ARRAYS-1:0][     HALF_W-1:0] o_operand_7;
  logic        [NUM_ARRAYS-1:0]                  o_hit_7;
  logic        [NUM_ARRAYS-1:0]                  o_active_8;
  logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_8;
  logic        [NUM_ARRAYS-1:0]                  o_out_check;
  logic        [NUM_ARRAYS-1:0][     HALF_W-1:0] o_out;
  logic        [NUM_ARRAYS-1:0]                  o_read_check;
  logic        [NUM_ARRAYS-1:0][     WORD_W-1:0] o_read_word;

  // Model both arrays whole
  gdp_ma_salu_track #(
      .NUM_WORDS(ARRAY_DEPTH)
  ) u_track (
      .*,
      .i_track('0)
  );

  always_comb begin
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      slot_valid[cycle] = i_slot[cycle].valid;
      slot_reg[cycle]   = i_slot[cycle].valid && (i_slot[cycle].kind != SLOT_PHV);
    end
  end

  assign reg_read_8 = i_slot[CYC_WRITE_BACK].valid &&
      (i_slot[CYC_WRITE_BACK].kind == SLOT_REG_READ);
  assign reg_sampled = slot_reg[CYC_ARRAY_READ] || slot_reg[CYC_UPDATE];
  assign phv_6 = i_slot[CYC_ARRAY_READ].valid && (i_slot[CYC_ARRAY_READ].kind == SLOT_PHV);
  assign phv_8 = i_slot[CYC_WRITE_BACK].valid && (i_slot[CYC_WRITE_BACK].kind == SLOT_PHV);

  // Check the slot rules and the sources that the unit samples
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_valid & (slot_valid >> 1)) == '0);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(slot_reg) <= 1);
  a_no_slot_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clearing |-> slot_valid == '0);
  a_sources_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phv_6 && !i_advance |=> $stable(
      {i_instr, i_instr_apply, i_action_data, i_sel_phv}
  ));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_sampled ##1 reg_sampled |-> $stable(
      i_ra_req
  ));

  // Check the answers against the sequential model
  a_ra_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ra_done == o_ra_arrived);

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array
    a_ra_rdata :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reg_read_8 && o_read_check[array] |-> i_ra_rdata == o_read_word[array]);
    a_salu_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        phv_8 && o_out_check[array] |-> i_salu_out[array] == o_out[array]);
  end

endmodule

bind gdp_ma_salu gdp_ma_salu_sva u_salu_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_advance    (i_advance),
    .i_slot       (i_slot),
    .i_reg_hash   (i_reg_hash),
    .i_action_data(i_action_data),
    .i_instr      (i_instr),
    .i_instr_apply(i_instr_apply),
    .i_sel_phv    (i_sel_phv),
    .i_ra_req     (i_ra_req),
    .i_clearing   (o_clearing),
    .i_ra_done    (o_ra_done),
    .i_ra_rdata   (o_ra_rdata),
    .i_salu_out   (o_salu_out)
);
