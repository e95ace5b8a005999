// Stateful ALU observer

module gdp_ma_salu_track
  import gdp_pkg::PHV_W;
  import gdp_ma_pkg::*;
#(
    parameter int unsigned NUM_WORDS = ARRAY_DEPTH
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_advance,
    input slot_t       [     LAST_CYC:0]                  i_slot,
    input logic        [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] i_reg_hash,
    input logic        [     DATA_W-1:0]                  i_action_data,
    input salu_instr_t [ NUM_ARRAYS-1:0]                  i_instr,
    input logic                                           i_instr_apply,
    input logic        [      PHV_W-1:0]                  i_sel_phv,
    input ra_req_t                                        i_ra_req,
    input logic                                           i_clearing,
    input logic        [ARRAY_IDX_W-1:0]                  i_track,

    output logic                                          o_ra_arrived,
    output logic        [NUM_ARRAYS-1:0][     WORD_W-1:0] o_word,
    output logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_hash,
    output logic        [NUM_ARRAYS-1:0]                  o_active_7,
    output logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_7,
    output salu_instr_t [NUM_ARRAYS-1:0]                  o_instr_7,
    output logic        [NUM_ARRAYS-1:0][     HALF_W-1:0] o_operand_7,
    output logic        [NUM_ARRAYS-1:0]                  o_hit_7,
    output logic        [NUM_ARRAYS-1:0]                  o_active_8,
    output logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] o_index_8,
    output logic        [NUM_ARRAYS-1:0]                  o_out_check,
    output logic        [NUM_ARRAYS-1:0][     HALF_W-1:0] o_out,
    output logic        [NUM_ARRAYS-1:0]                  o_read_check,
    output logic        [NUM_ARRAYS-1:0][     WORD_W-1:0] o_read_word
);

  localparam int unsigned WORD_ADDR_W = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1;

  logic ra_arrived_r;

  // Read a container of the PHV as the interface numbers it
  function automatic logic [HALF_W-1:0] container(input logic [PHV_W-1:0] phv,
                                                  input logic [CONT_W-1:0] number);
    int unsigned first;
    logic [HALF_W-1:0] value;
    value = '0;
    if (number < CONT_W'(CONT_BASE_16)) begin
      value = HALF_W'(phv[8*number+:8]);
    end else if (number < CONT_W'(CONT_BASE_32)) begin
      first = BYTE_BASE_16 + 2 * (int'(number) - CONT_BASE_16);
      value = HALF_W'({phv[8*first+:8], phv[8*(first+1)+:8]});
    end else if (number < CONT_W'(NUM_CONTAINERS)) begin
      first = BYTE_BASE_32 + 4 * (int'(number) - CONT_BASE_32);
      value = {phv[8*first+:8], phv[8*(first+1)+:8], phv[8*(first+2)+:8], phv[8*(first+3)+:8]};
    end
    return value;
  endfunction

  // Apply one update kind to a half
  function automatic logic [HALF_W-1:0] update(input update_e kind, input logic [HALF_W-1:0] half,
                                               input logic [HALF_W-1:0] operand,
                                               input logic carry_in);
    case (kind)
      UPD_SET:   return operand;
      UPD_ADD:   return half + operand;
      UPD_SUB:   return half - operand;
      UPD_INC:   return half + 1'b1;
      UPD_MAX:   return (half < operand) ? operand : half;
      UPD_MIN:   return (half < operand) ? half : operand;
      UPD_OR:    return half | operand;
      UPD_CLEAR: return '0;
      UPD_CARRY: return half + HALF_W'(carry_in);
      default:   return half;
    endcase
  endfunction

  // Run one enabled instruction on a word, giving the new word and the output
  function automatic logic [WORD_W+HALF_W-1:0] execute(
      input salu_instr_t instr, input logic [WORD_W-1:0] word, input logic [HALF_W-1:0] operand);
    logic    [HALF_W-1:0] lo;
    logic    [HALF_W-1:0] hi;
    logic                 holds;
    update_e              lo_kind;
    update_e              hi_kind;
    logic                 carry;
    logic    [HALF_W-1:0] new_lo;
    logic    [HALF_W-1:0] new_hi;
    logic    [HALF_W-1:0] out;
    lo = word[HALF_W-1:0];
    hi = word[WORD_W-1:HALF_W];
    case (instr.cond)
      COND_ALWAYS: holds = 1'b1;
      COND_EQ:     holds = (lo == operand);
      COND_NE:     holds = (lo != operand);
      COND_LT:     holds = (lo < operand);
      COND_GE:     holds = (lo >= operand);
      default:     holds = 1'b0;
    endcase
    lo_kind = holds ? instr.lo_true : instr.lo_false;
    hi_kind = holds ? instr.hi_true : instr.hi_false;
    carry = ((lo_kind == UPD_ADD) && ({1'b0, lo} + {1'b0, operand} >= 33'h1_0000_0000)) ||
        ((lo_kind == UPD_INC) && (lo == '1));
    new_lo = (lo_kind == UPD_CARRY) ? lo : update(lo_kind, lo, operand, 1'b0);
    new_hi = update(hi_kind, hi, operand, carry);
    case (instr.out_sel)
      OUT_OLD_LO: out = lo;
      OUT_OLD_HI: out = hi;
      OUT_NEW_LO: out = new_lo;
      OUT_NEW_HI: out = new_hi;
      OUT_COND:   out = HALF_W'(holds);
      default:    out = '0;
    endcase
    return {new_hi, new_lo, out};
  endfunction

  // Mark the first cycle 8 of a register slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_arrived_r <= 1'b0;
    end else begin
      ra_arrived_r <= i_advance && i_slot[CYC_UPDATE].valid &&
          (i_slot[CYC_UPDATE].kind != SLOT_PHV);
    end
  end

  assign o_ra_arrived = ra_arrived_r;

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array
    // Words of the sequential model, either the whole array or the one word at i_track
    logic        [       WORD_W-1:0] words_r      [NUM_WORDS];
    logic        [  WORD_ADDR_W-1:0] track_addr;
    logic        [  WORD_ADDR_W-1:0] addr_7;
    logic        [       WORD_W-1:0] word_7;
    logic        [  ARRAY_IDX_W-1:0] hash_r;
    logic        [       HALF_W-1:0] operand;
    logic                            active_6;
    logic        [  ARRAY_IDX_W-1:0] index_6;
    logic                            active_7_r;
    logic        [  ARRAY_IDX_W-1:0] index_7_r;
    salu_instr_t                     instr_7_r;
    logic        [       HALF_W-1:0] operand_7_r;
    slot_kind_e                      kind_7;
    logic                            hit_7;
    logic        [WORD_W+HALF_W-1:0] result_7;
    logic                            active_8_r;
    logic        [  ARRAY_IDX_W-1:0] index_8_r;
    logic                            out_check_r;
    logic        [       HALF_W-1:0] out_r;
    logic                            read_check_r;
    logic        [       WORD_W-1:0] read_word_r;

    // Take the hash as the slot leaves cycle 4
    always_ff @(posedge i_clk) begin
      if (i_advance && i_slot[CYC_COMPARE].valid) begin
        hash_r <= i_reg_hash[array];
      end
    end

    // Decide index, operand and use of this array in cycle 6
    assign active_6 = i_slot[CYC_ARRAY_READ].valid &&
        ((i_slot[CYC_ARRAY_READ].kind == SLOT_PHV) ? (i_instr_apply && i_instr[array].enable) :
                                                     (i_ra_req.array == 1'(array)));

    always_comb begin
      if (i_slot[CYC_ARRAY_READ].kind != SLOT_PHV) begin
        index_6 = i_ra_req.index;
      end else if (i_instr[array].index_src == INDEX_DATA) begin
        index_6 = i_action_data[ARRAY_IDX_W-1:0];
      end else begin
        index_6 = hash_r;
      end
    end

    always_comb begin
      case (i_instr[array].opnd_src)
        OPND_CONT: operand = container(i_sel_phv, i_instr[array].opnd_cont);
        OPND_DATA: operand = i_action_data;
        default:   operand = i_instr[array].constant;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (i_advance && i_slot[CYC_ARRAY_READ].valid) begin
        active_7_r  <= active_6;
        index_7_r   <= index_6;
        instr_7_r   <= i_instr[array];
        operand_7_r <= operand;
      end
    end

    // Apply the slot to the model as it leaves cycle 7, and clear every word with the sweep
    assign track_addr = (NUM_WORDS > 1) ? WORD_ADDR_W'(i_track) : '0;
    assign addr_7 = (NUM_WORDS > 1) ? WORD_ADDR_W'(index_7_r) : '0;
    assign word_7 = words_r[addr_7];
    assign kind_7 = i_slot[CYC_UPDATE].kind;
    assign hit_7 = active_7_r && ((NUM_WORDS > 1) || (index_7_r == i_track));
    assign result_7 = execute(instr_7_r, word_7, operand_7_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clearing) begin
        for (int word = 0; word < NUM_WORDS; word++) begin
          words_r[word] <= '0;
        end
      end else if (i_advance && i_slot[CYC_UPDATE].valid && hit_7) begin
        if (kind_7 == SLOT_PHV) begin
          words_r[addr_7] <= result_7[WORD_W+HALF_W-1:HALF_W];
        end else if (kind_7 == SLOT_REG_WRITE) begin
          words_r[addr_7] <= i_ra_req.wdata;
        end
      end
    end

    // Keep the expected answers for cycle 8
    always_ff @(posedge i_clk) begin
      if (i_advance && i_slot[CYC_UPDATE].valid) begin
        active_8_r   <= active_7_r;
        index_8_r    <= index_7_r;
        out_check_r  <= (kind_7 == SLOT_PHV) && (!active_7_r || hit_7);
        out_r        <= active_7_r ? result_7[HALF_W-1:0] : '0;
        read_check_r <= (kind_7 == SLOT_REG_READ) && hit_7;
        read_word_r  <= word_7;
      end
    end

    assign o_word[array] = words_r[track_addr];
    assign o_hash[array] = hash_r;
    assign o_active_7[array] = active_7_r;
    assign o_index_7[array] = index_7_r;
    assign o_instr_7[array] = instr_7_r;
    assign o_operand_7[array] = operand_7_r;
    assign o_hit_7[array] = hit_7;
    assign o_active_8[array] = active_8_r;
    assign o_index_8[array] = index_8_r;
    assign o_out_check[array] = out_check_r;
    assign o_out[array] = out_r;
    assign o_read_check[array] = read_check_r;
    assign o_read_word[array] = read_word_r;
  end

endmodule
