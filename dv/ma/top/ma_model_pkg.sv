// Match-action stage reference model

package ma_model_pkg;

  import gdp_pkg::*;
  import gdp_ma_pkg::*;

  // Defined bits of the read-write registers
  localparam bit [31:0] MA_CTRL_BITS = 32'h0000_0001;
  localparam bit [31:0] MA_ERR_BITS = 32'h0000_0007;
  localparam bit [31:0] MA_KEY_SEL_BITS = 32'h7F7F_7F7F;
  localparam bit [31:0] MA_DEFAULT_ACTION_BITS = 32'h0000_000F;
  localparam bit [31:0] MA_ACT_OP_BITS = 32'h037F_7FF7;
  localparam bit [31:0] MA_ACT_META_BITS = 32'h8000_00F1;
  localparam bit [31:0] MA_SALU_CTRL_BITS = 32'h077F_0373;
  localparam bit [31:0] MA_SALU_UPDATE_BITS = 32'h0000_FFFF;
  localparam bit [31:0] MA_ROW_ACTION_BITS = 32'h0000_030F;
  localparam bit [31:0] MA_RA_ADDR_BITS = 32'h0001_01FF;

  // ERR_STATUS bits
  localparam int MA_ERR_DUP_HIT = 0;
  localparam int MA_ERR_NO_ACTION = 1;
  localparam int MA_ERR_INPUT_ERROR = 2;

  // STATUS bits
  localparam int MA_STATUS_BANK = 0;
  localparam int MA_STATUS_DRAIN = 1;
  localparam int MA_STATUS_CLEARING = 2;
  localparam int MA_STATUS_IDLE = 3;
  localparam int MA_STATUS_RA_BUSY = 4;

  typedef struct {
    bit [1791:0] data;
    bit [31:0]   bitmap;
    bit [3:0]    prog;
    bit [7:0]    offset;
    bit [15:0]   l4_csum;
    bit [15:0]   l4_sum;
    bit          error;
  } ma_phv_t;

  // Bank registers in register form
  typedef struct {
    bit [31:0] key_sel;
    bit [31:0] gw_mask;
    bit [31:0] gw_value;
    bit [31:0] default_action;
    bit [31:0] default_data;
    bit [31:0] match_mask[4];
    bit [31:0] reg_mask[4];
  } ma_bank_t;

  // Action word in register form, VALID kept apart from meta
  typedef struct {
    bit [31:0] op[4];
    bit [31:0] op_const[4];
    bit [31:0] meta;
    bit [31:0] bitmap_set;
    bit [31:0] bitmap_clear;
    bit [31:0] salu_ctrl[2];
    bit [31:0] salu_update[2];
    bit [31:0] salu_const[2];
    bit        valid;
  } ma_action_t;

  typedef struct {
    bit [127:0] key;
    bit [3:0]   action;
    bit [31:0]  data;
    bit [1:0]   valid;
  } ma_row_t;

  // Register field encoders
  function automatic bit [31:0] ma_act_op(bit [2:0] op, bit [3:0] byte_en, bit [6:0] dest,
                                          bit [6:0] src_a = 0, bit [1:0] src_b = 0);
    return {6'd0, src_b, 1'b0, src_a, 1'b0, dest, byte_en, 1'b0, op};
  endfunction

  function automatic bit [31:0] ma_salu_ctrl(bit enable, bit index_src, bit [2:0] cond,
                                             bit [1:0] opnd_src, bit [6:0] opnd_cont,
                                             bit [2:0] out_sel);
    return {5'd0, out_sel, 1'b0, opnd_cont, 6'd0, opnd_src, 1'b0, cond, 2'd0, index_src, enable};
  endfunction

  function automatic bit [31:0] ma_salu_update(bit [3:0] lo_true, bit [3:0] lo_false = 0,
                                               bit [3:0] hi_true = 0, bit [3:0] hi_false = 0);
    return {16'd0, hi_false, hi_true, lo_false, lo_true};
  endfunction

  function automatic bit [31:0] ma_act_meta(bit prog_en, bit [3:0] prog, bit valid);
    return {valid, 23'd0, prog, 3'd0, prog_en};
  endfunction

  function automatic bit [31:0] ma_act_cmd(bit [3:0] action, bit readback = 0);
    return {15'd0, readback, 12'd0, action};
  endfunction

  function automatic bit [31:0] ma_row_action(bit [3:0] action, bit valid0, bit valid1);
    return {22'd0, valid1, valid0, 4'd0, action};
  endfunction

  function automatic bit [31:0] ma_row_cmd(bit [7:0] row, bit way, bit readback = 0);
    return {15'd0, readback, 7'd0, way, row};
  endfunction

  function automatic bit [31:0] ma_ra_addr(bit array, bit [8:0] index);
    return {15'd0, array, 7'd0, index};
  endfunction

  function automatic bit [31:0] ma_key_sel(bit [6:0] word0, bit [6:0] word1, bit [6:0] word2,
                                           bit [6:0] word3);
    return {1'b0, word3, 1'b0, word2, 1'b0, word1, 1'b0, word0};
  endfunction

  // Container layout, width zero for 96 and up
  function automatic int ma_cont_bytes(int number);
    if (number < 0 || number >= NUM_CONTAINERS) return 0;
    if (number < CONT_BASE_16) return 1;
    if (number < CONT_BASE_32) return 2;
    return 4;
  endfunction

  // PHV byte holding the most significant byte of a container
  function automatic int ma_cont_first(int number);
    if (number < CONT_BASE_16) return number;
    if (number < CONT_BASE_32) return BYTE_BASE_16 + 2 * (number - CONT_BASE_16);
    return BYTE_BASE_32 + 4 * (number - CONT_BASE_32);
  endfunction

  function automatic bit [31:0] ma_cont_get(bit [1791:0] data, int number);
    bit [31:0] value = 0;
    int width = ma_cont_bytes(number);
    int first = ma_cont_first(number);
    for (int b = 0; b < width; b++) value = {value[23:0], data[8*(first+b)+:8]};
    return value;
  endfunction

  // Byte k of byte_en enables the k-th least significant byte of the container
  function automatic bit [1791:0] ma_cont_put(bit [1791:0] data, int number, bit [31:0] value,
                                              bit [3:0] byte_en = 4'hF);
    int width = ma_cont_bytes(number);
    int first = ma_cont_first(number);
    for (int k = 0; k < width; k++)
    if (byte_en[k]) data[8*(first+width-1-k)+:8] = value[8*k+:8];
    return data;
  endfunction

  function automatic bit [31:0] ma_phv_cont(ma_phv_t phv, int number);
    return ma_cont_get(phv.data, number);
  endfunction

  function automatic void ma_phv_set_cont(ref ma_phv_t phv, input int number,
                                          input bit [31:0] value, input bit [3:0] byte_en = 4'hF);
    phv.data = ma_cont_put(phv.data, number, value, byte_en);
  endfunction

  // CRC over the key from bit 127 down, generator without its top term
  function automatic bit [8:0] ma_crc(bit [127:0] key, int width, bit [8:0] poly);
    bit [8:0] crc = 0;
    for (int i = 127; i >= 0; i--) begin
      bit feedback = crc[width-1] ^ key[i];
      crc = crc << 1;
      if (feedback) crc ^= poly;
      if (width == 8) crc[8] = 0;
    end
    return crc;
  endfunction

  // Differences as expected/seen, PHV bytes by number
  function automatic string ma_phv_diff(ma_phv_t expected, ma_phv_t seen);
    string text = "";
    int shown = 0;
    if (expected.bitmap != seen.bitmap)
      text = {text, $sformatf(" bitmap %08h/%08h", expected.bitmap, seen.bitmap)};
    if (expected.prog != seen.prog)
      text = {text, $sformatf(" prog %0h/%0h", expected.prog, seen.prog)};
    if (expected.offset != seen.offset)
      text = {text, $sformatf(" offset %0d/%0d", expected.offset, seen.offset)};
    if (expected.l4_csum != seen.l4_csum)
      text = {text, $sformatf(" l4_csum %04h/%04h", expected.l4_csum, seen.l4_csum)};
    if (expected.l4_sum != seen.l4_sum)
      text = {text, $sformatf(" l4_sum %04h/%04h", expected.l4_sum, seen.l4_sum)};
    if (expected.error != seen.error)
      text = {text, $sformatf(" error %0b/%0b", expected.error, seen.error)};
    for (int b = 0; b < PHV_BYTES; b++) begin
      if (expected.data[8*b+:8] == seen.data[8*b+:8]) continue;
      if (shown < 8)
        text = {text, $sformatf(" phv [%0d] %02h/%02h", b, expected.data[8*b+:8],
                                seen.data[8*b+:8])};
      shown++;
    end
    if (shown > 8) text = {text, $sformatf(" and %0d more bytes", shown - 8)};
    return text == "" ? "" : {"expected/seen:", text};
  endfunction

  class ma_model;
    // Configuration
    bit enable;
    bit active;
    ma_bank_t banks[2];
    ma_action_t actions[2][16];
    ma_row_t rows[2][256];
    bit [63:0] arrays[2][512];

    // Staging and access registers
    ma_action_t act_stage;
    bit [31:0] row_key[4];
    bit [31:0] row_action;
    bit [31:0] row_data;
    bit [31:0] ra_addr;
    bit [31:0] ra_wdata_lo;
    bit [31:0] ra_wdata_hi;
    bit [31:0] ra_rdata_lo;
    bit [31:0] ra_rdata_hi;

    // Status and counters
    bit [2:0]  err_status;
    bit [31:0] cnt_in;
    bit [31:0] cnt_hit;
    bit [31:0] cnt_miss;
    bit [31:0] cnt_bypass;

    // Last PHV
    bit         last_bypass;
    bit         last_hit;
    bit         last_hit_a;
    bit         last_hit_b;
    bit         last_way;
    bit [3:0]   last_action;
    bit [31:0]  last_data;
    bit         last_action_valid;
    bit [127:0] last_key;
    bit [127:0] last_match_key;
    bit [127:0] last_reg_key;
    bit [7:0]   last_row_a;
    bit [7:0]   last_row_b;
    bit [8:0]   last_index[2];
    bit         last_salu_enable[2];
    bit         last_cond[2];
    bit [31:0]  last_salu_out[2];

    function new();
      foreach (rows[w, r]) rows[w][r] = '{default: 0};
      foreach (actions[b, a]) actions[b][a] = '{default: 0};
      reset();
    endfunction

    // Match row and action word contents survive, valid bits do not
    function void reset();
      enable = 0;
      active = 0;
      foreach (banks[b]) banks[b] = '{default: 0};
      foreach (actions[b, a]) actions[b][a].valid = 0;
      foreach (rows[w, r]) rows[w][r].valid = 0;
      act_stage = '{default: 0};
      foreach (row_key[w]) row_key[w] = 0;
      row_action = 0;
      row_data = 0;
      ra_addr = 0;
      ra_wdata_lo = 0;
      ra_wdata_hi = 0;
      ra_rdata_lo = 0;
      ra_rdata_hi = 0;
      err_status = 0;
      cnt_in = 0;
      cnt_hit = 0;
      cnt_miss = 0;
      cnt_bypass = 0;
      clear_arrays();
      clear_last();
    endfunction

    function void clear_arrays();
      foreach (arrays[i, w]) arrays[i][w] = 0;
    endfunction

    function void clear_last();
      last_bypass = 0;
      last_hit = 0;
      last_hit_a = 0;
      last_hit_b = 0;
      last_way = 0;
      last_action = 0;
      last_data = 0;
      last_action_valid = 0;
      last_key = 0;
      last_match_key = 0;
      last_reg_key = 0;
      last_row_a = 0;
      last_row_b = 0;
      foreach (last_index[i]) begin
        last_index[i] = 0;
        last_salu_enable[i] = 0;
        last_cond[i] = 0;
        last_salu_out[i] = 0;
      end
    endfunction

    function bit active_bank();
      return active;
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                                     bit [31:0] bits = 32'hFFFF_FFFF);
      bit [31:0] lanes;
      for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{strb[b]}};
      return ((old & ~lanes) | (data & lanes)) & bits;
    endfunction

    // Register classes of a word address
    static function bit is_bank_reg(bit [11:0] addr);
      if (addr inside {MA_KEY_SEL, MA_GW_MASK, MA_GW_VALUE, MA_DEFAULT_ACTION, MA_DEFAULT_DATA})
        return 1;
      return addr inside {[MA_MATCH_MASK0 : MA_MATCH_MASK0 + 12],
                          [MA_REG_MASK0 : MA_REG_MASK0 + 12]};
    endfunction

    static function bit is_stage_reg(bit [11:0] addr);
      if (addr inside {[MA_ACT_OP0 : MA_ACT_OP0 + 28], MA_ACT_META, MA_ACT_SET, MA_ACT_CLEAR})
        return 1;
      if (addr inside {[MA_ACT_SALU0_CTRL : MA_ACT_SALU0_CONST]}) return 1;
      if (addr inside {[MA_ACT_SALU0_CTRL + 16 : MA_ACT_SALU0_CONST + 16]}) return 1;
      return addr inside {[MA_ROW_KEY0 : MA_ROW_DATA]};
    endfunction

    static function bit is_read_only(bit [11:0] addr);
      return addr inside {MA_ID, MA_STATUS, MA_CNT_IN, MA_CNT_HIT, MA_CNT_MISS, MA_CNT_BYPASS,
                          MA_RA_RDATA_LO, MA_RA_RDATA_HI};
    endfunction

    static function bit is_mapped(bit [11:0] addr);
      addr[1:0] = 0;
      if (addr inside {[MA_ID : MA_CNT_BYPASS]}) return 1;
      if (is_bank_reg(addr) || is_stage_reg(addr)) return 1;
      return addr inside {MA_ACT_CMD, MA_ROW_CMD, [MA_RA_ADDR : MA_RA_CMD]};
    endfunction

    // Staging register of an address, for reads and merged writes
    function bit [31:0] stage_read(bit [11:0] addr);
      int j = (addr - MA_ACT_OP0) / ACT_OP_STRIDE;
      int i = (addr - MA_ACT_SALU0_CTRL) / ACT_SALU_STRIDE;
      if (addr inside {[MA_ACT_OP0 : MA_ACT_OP0 + 28]})
        return addr[2] ? act_stage.op_const[j] : act_stage.op[j];
      if (addr inside {[MA_ROW_KEY0 : MA_ROW_KEY0 + 12]}) return row_key[addr[3:2]];
      case (addr)
        MA_ACT_META: return act_stage.meta;
        MA_ACT_SET: return act_stage.bitmap_set;
        MA_ACT_CLEAR: return act_stage.bitmap_clear;
        MA_ROW_ACTION: return row_action;
        MA_ROW_DATA: return row_data;
        default: ;
      endcase
      case (addr[3:0])
        4'h0: return act_stage.salu_ctrl[i];
        4'h4: return act_stage.salu_update[i];
        default: return act_stage.salu_const[i];
      endcase
    endfunction

    function void stage_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      int j = (addr - MA_ACT_OP0) / ACT_OP_STRIDE;
      int i = (addr - MA_ACT_SALU0_CTRL) / ACT_SALU_STRIDE;
      bit [31:0] value;
      if (addr inside {[MA_ACT_OP0 : MA_ACT_OP0 + 28]}) begin
        if (addr[2]) act_stage.op_const[j] = merge(act_stage.op_const[j], data, strb);
        else act_stage.op[j] = merge(act_stage.op[j], data, strb, MA_ACT_OP_BITS);
        return;
      end
      if (addr inside {[MA_ROW_KEY0 : MA_ROW_KEY0 + 12]}) begin
        row_key[addr[3:2]] = merge(row_key[addr[3:2]], data, strb);
        return;
      end
      case (addr)
        MA_ACT_META: act_stage.meta = merge(act_stage.meta, data, strb, MA_ACT_META_BITS);
        MA_ACT_SET: act_stage.bitmap_set = merge(act_stage.bitmap_set, data, strb);
        MA_ACT_CLEAR: act_stage.bitmap_clear = merge(act_stage.bitmap_clear, data, strb);
        MA_ROW_ACTION: row_action = merge(row_action, data, strb, MA_ROW_ACTION_BITS);
        MA_ROW_DATA: row_data = merge(row_data, data, strb);
        default:
        case (addr[3:0])
          4'h0:
          act_stage.salu_ctrl[i] = merge(act_stage.salu_ctrl[i], data, strb, MA_SALU_CTRL_BITS);
          4'h4:
          act_stage.salu_update[i] =
              merge(act_stage.salu_update[i], data, strb, MA_SALU_UPDATE_BITS);
          default: act_stage.salu_const[i] = merge(act_stage.salu_const[i], data, strb);
        endcase
      endcase
    endfunction

    // Bank register of the given bank
    function bit [31:0] bank_read(bit bank, bit [11:0] addr);
      if (addr inside {[MA_MATCH_MASK0 : MA_MATCH_MASK0 + 12]})
        return banks[bank].match_mask[addr[3:2]];
      if (addr inside {[MA_REG_MASK0 : MA_REG_MASK0 + 12]}) return banks[bank].reg_mask[addr[3:2]];
      case (addr)
        MA_KEY_SEL: return banks[bank].key_sel;
        MA_GW_MASK: return banks[bank].gw_mask;
        MA_GW_VALUE: return banks[bank].gw_value;
        MA_DEFAULT_ACTION: return banks[bank].default_action;
        default: return banks[bank].default_data;
      endcase
    endfunction

    function void bank_write(bit bank, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      int w = addr[3:2];
      if (addr inside {[MA_MATCH_MASK0 : MA_MATCH_MASK0 + 12]})
        banks[bank].match_mask[w] = merge(banks[bank].match_mask[w], data, strb);
      else if (addr inside {[MA_REG_MASK0 : MA_REG_MASK0 + 12]})
        banks[bank].reg_mask[w] = merge(banks[bank].reg_mask[w], data, strb);
      else
        case (addr)
          MA_KEY_SEL: banks[bank].key_sel = merge(banks[bank].key_sel, data, strb, MA_KEY_SEL_BITS);
          MA_GW_MASK: banks[bank].gw_mask = merge(banks[bank].gw_mask, data, strb);
          MA_GW_VALUE: banks[bank].gw_value = merge(banks[bank].gw_value, data, strb);
          MA_DEFAULT_ACTION:
          banks[bank].default_action =
              merge(banks[bank].default_action, data, strb, MA_DEFAULT_ACTION_BITS);
          default: banks[bank].default_data = merge(banks[bank].default_data, data, strb);
        endcase
    endfunction

    // The model completes a register access at once, so it is never busy itself. Pass ra_busy
    // and clearing as the DUT has them, and call RA_CMD only when the DUT would take it.
    function bit write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit drain = 0,
                       bit idle = 1, bit ra_busy = 0, bit clearing = 0);
      bit full = strb == 4'hF;
      bit shadow = !active;
      addr[1:0] = 0;

      // Refuse unmapped and read-only
      if (!is_mapped(addr) || is_read_only(addr)) return 1;

      if (is_bank_reg(addr)) begin
        if (drain) return 1;
        bank_write(shadow, addr, data, strb);
        return 0;
      end

      if (is_stage_reg(addr)) begin
        stage_write(addr, data, strb);
        return 0;
      end

      case (addr)
        MA_CTRL: begin
          if (!full) return 1;
          if (data[2]) begin
            if (data[0] || enable || !idle || ra_busy || clearing) return 1;
            clear_arrays();
          end
          enable = data[0];
          if (data[1]) active = !active;
        end

        MA_ERR_STATUS: begin
          if (!full) return 1;
          err_status &= ~data[2:0];
        end

        MA_ACT_CMD: begin
          if (!full) return 1;
          if (data[16]) begin
            act_stage = actions[shadow][data[3:0]];
            act_stage.meta[31] = act_stage.valid;
            act_stage.valid = 0;
          end else begin
            if (drain) return 1;
            actions[shadow][data[3:0]] = act_stage;
            actions[shadow][data[3:0]].meta[31] = 0;
            actions[shadow][data[3:0]].valid = act_stage.meta[31];
          end
        end

        MA_ROW_CMD: begin
          if (!full) return 1;
          if (data[16]) begin
            ma_row_t row = rows[data[8]][data[7:0]];
            row_key[0] = row.key[127:96];
            row_key[1] = row.key[95:64];
            row_key[2] = row.key[63:32];
            row_key[3] = row.key[31:0];
            row_action = ma_row_action(row.action, row.valid[0], row.valid[1]);
            row_data = row.data;
          end else begin
            rows[data[8]][data[7:0]] = '{
                key: {row_key[0], row_key[1], row_key[2], row_key[3]},
                action: row_action[3:0],
                data: row_data,
                valid: row_action[9:8]
            };
          end
        end

        MA_RA_ADDR, MA_RA_WDATA_LO, MA_RA_WDATA_HI: begin
          if (ra_busy) return 1;
          case (addr)
            MA_RA_ADDR: ra_addr = merge(ra_addr, data, strb, MA_RA_ADDR_BITS);
            MA_RA_WDATA_LO: ra_wdata_lo = merge(ra_wdata_lo, data, strb);
            default: ra_wdata_hi = merge(ra_wdata_hi, data, strb);
          endcase
        end

        MA_RA_CMD: begin
          if (!full || ra_busy) return 1;
          if (data[0]) arrays[ra_addr[16]][ra_addr[8:0]] = {ra_wdata_hi, ra_wdata_lo};
          else {ra_rdata_hi, ra_rdata_lo} = arrays[ra_addr[16]][ra_addr[8:0]];
        end

        default: ;
      endcase
      return 0;
    endfunction

    // STATUS reads with DRAIN, CLEARING, IDLE and RA_BUSY as zero
    function bit [31:0] read(bit [11:0] addr, output bit slverr);
      addr[1:0] = 0;
      slverr = !is_mapped(addr);
      if (slverr) return 0;
      if (is_bank_reg(addr)) return bank_read(!active, addr);
      if (is_stage_reg(addr)) return stage_read(addr);
      case (addr)
        MA_ID: return MA_ID_VALUE;
        MA_CTRL: return {31'd0, enable};
        MA_STATUS: return {31'd0, active};
        MA_ERR_STATUS: return {29'd0, err_status};
        MA_CNT_IN: return cnt_in;
        MA_CNT_HIT: return cnt_hit;
        MA_CNT_MISS: return cnt_miss;
        MA_CNT_BYPASS: return cnt_bypass;
        MA_RA_ADDR: return ra_addr;
        MA_RA_WDATA_LO: return ra_wdata_lo;
        MA_RA_WDATA_HI: return ra_wdata_hi;
        MA_RA_RDATA_LO: return ra_rdata_lo;
        MA_RA_RDATA_HI: return ra_rdata_hi;
        default: return 0;
      endcase
    endfunction

    // Hashes
    static function bit [7:0] hash_row_a(bit [127:0] key);
      return 8'(ma_crc(key, 8, {1'b0, ROW_POLY_A}));
    endfunction

    static function bit [7:0] hash_row_b(bit [127:0] key);
      return 8'(ma_crc(key, 8, {1'b0, ROW_POLY_B}));
    endfunction

    static function bit [8:0] hash_reg(int array, bit [127:0] key);
      return ma_crc(key, 9, array == 0 ? REG_POLY_0 : REG_POLY_1);
    endfunction

    function bit [127:0] key_of(ma_phv_t in, bit bank);
      bit [31:0] sel = banks[bank].key_sel;
      return {ma_cont_get(in.data, sel[6:0]), ma_cont_get(in.data, sel[14:8]),
              ma_cont_get(in.data, sel[22:16]), ma_cont_get(in.data, sel[30:24])};
    endfunction

    function bit [127:0] mask_of(bit [31:0] mask[4]);
      return {mask[0], mask[1], mask[2], mask[3]};
    endfunction

    // Array words
    function bit [63:0] array_word(int array, int index);
      return arrays[array][index];
    endfunction

    function void set_array_word(int array, int index, bit [63:0] value);
      arrays[array][index] = value;
    endfunction

    // New value of one half
    static function bit [31:0] update(bit [3:0] kind, bit [31:0] h, bit [31:0] operand,
                                      bit carry);
      case (kind)
        UPD_SET: return operand;
        UPD_ADD: return h + operand;
        UPD_SUB: return h - operand;
        UPD_INC: return h + 1;
        UPD_MAX: return h > operand ? h : operand;
        UPD_MIN: return h < operand ? h : operand;
        UPD_OR: return h | operand;
        UPD_CLEAR: return 0;
        UPD_CARRY: return h + 32'(carry);
        default: return h;
      endcase
    endfunction

    static function bit condition(bit [2:0] cond, bit [31:0] lo, bit [31:0] operand);
      case (cond)
        COND_ALWAYS: return 1;
        COND_EQ: return lo == operand;
        COND_NE: return lo != operand;
        COND_LT: return lo < operand;
        COND_GE: return lo >= operand;
        default: return 0;
      endcase
    endfunction

    // One stateful instruction, updating its array
    function bit [31:0] run_salu(int i, ma_action_t word, ma_phv_t in, bit [31:0] data,
                                 bit [127:0] reg_key);
      bit [31:0] ctrl = word.salu_ctrl[i];
      bit [31:0] kinds = word.salu_update[i];
      bit [8:0] index;
      bit [31:0] operand, lo, hi, new_lo, new_hi;
      bit [3:0] lo_kind, hi_kind;
      bit holds, carry;

      if (!ctrl[0]) return 0;
      last_salu_enable[i] = 1;

      // Pick index and operand
      index = ctrl[1] ? data[8:0] : hash_reg(i, reg_key);
      case (ctrl[9:8])
        OPND_CONT: operand = ma_cont_get(in.data, ctrl[22:16]);
        OPND_DATA: operand = data;
        default: operand = word.salu_const[i];
      endcase
      last_index[i] = index;

      // Read, compare, update, write back
      {hi, lo} = arrays[i][index];
      holds = condition(ctrl[6:4], lo, operand);
      lo_kind = holds ? kinds[3:0] : kinds[7:4];
      hi_kind = holds ? kinds[11:8] : kinds[15:12];
      carry = (lo_kind == UPD_ADD && 33'(lo) + 33'(operand) >= 33'h1_0000_0000) ||
              (lo_kind == UPD_INC && lo == 32'hFFFF_FFFF);
      new_lo = lo_kind == UPD_CARRY ? lo : update(lo_kind, lo, operand, 0);
      new_hi = update(hi_kind, hi, operand, carry);
      arrays[i][index] = {new_hi, new_lo};
      last_cond[i] = holds;

      case (ctrl[26:24])
        OUT_OLD_LO: return lo;
        OUT_OLD_HI: return hi;
        OUT_NEW_LO: return new_lo;
        OUT_NEW_HI: return new_hi;
        OUT_COND: return 32'(holds);
        default: return 0;
      endcase
    endfunction

    static function bit [31:0] alu(bit [2:0] op, bit [31:0] a, bit [31:0] b);
      case (op)
        OP_SET: return b;
        OP_ADD: return a + b;
        OP_SUB: return a - b;
        OP_AND: return a & b;
        OP_OR: return a | b;
        default: return a ^ b;
      endcase
    endfunction

    function ma_phv_t process(ma_phv_t in, bit bank);
      ma_phv_t out = in;
      ma_bank_t cfg = banks[bank];
      ma_row_t row_a, row_b;
      ma_action_t word;
      bit [3:0] action;
      bit [31:0] data;

      clear_last();
      cnt_in++;

      // Gateway
      if (in.error || (in.bitmap & cfg.gw_mask) != cfg.gw_value) begin
        cnt_bypass++;
        if (in.error) err_status[MA_ERR_INPUT_ERROR] = 1;
        last_bypass = 1;
        return in;
      end

      // Key and hashes
      last_key = key_of(in, bank);
      last_match_key = last_key & mask_of(cfg.match_mask);
      last_reg_key = last_key & mask_of(cfg.reg_mask);
      last_row_a = hash_row_a(last_match_key);
      last_row_b = hash_row_b(last_match_key);

      // Look up both ways, way A first
      row_a = rows[0][last_row_a];
      row_b = rows[1][last_row_b];
      last_hit_a = row_a.valid[bank] && row_a.key == last_match_key;
      last_hit_b = row_b.valid[bank] && row_b.key == last_match_key;
      last_hit = last_hit_a || last_hit_b;
      if (last_hit_a) begin
        action = row_a.action;
        data = row_a.data;
      end else if (last_hit_b) begin
        action = row_b.action;
        data = row_b.data;
        last_way = 1;
      end else begin
        action = cfg.default_action[3:0];
        data = cfg.default_data;
      end
      if (last_hit_a && last_hit_b) err_status[MA_ERR_DUP_HIT] = 1;
      if (last_hit) cnt_hit++;
      else cnt_miss++;
      last_action = action;
      last_data = data;

      // Action word
      word = actions[bank][action];
      last_action_valid = word.valid;
      if (!word.valid) begin
        err_status[MA_ERR_NO_ACTION] = 1;
        return in;
      end

      // Stateful instructions, array 0 first
      for (int i = 0; i < 2; i++) last_salu_out[i] = run_salu(i, word, in, data, last_reg_key);

      // ALU operations on the PHV as it entered, the higher one last
      for (int j = 0; j < 4; j++) begin
        bit [31:0] op = word.op[j];
        bit [31:0] a = ma_cont_get(in.data, op[22:16]);
        bit [31:0] b;
        if (op[2:0] > OP_XOR) continue;
        case (op[25:24])
          SRC_B_CONST: b = word.op_const[j];
          SRC_B_DATA: b = data;
          SRC_B_SALU0: b = last_salu_out[0];
          default: b = last_salu_out[1];
        endcase
        out.data = ma_cont_put(out.data, op[14:8], alu(op[2:0], a, b), op[7:4]);
      end

      // Metadata
      out.bitmap = (in.bitmap & ~word.bitmap_clear) | word.bitmap_set;
      if (word.meta[0]) out.prog = word.meta[7:4];
      return out;
    endfunction

    // Last PHV in one line
    function string last_text();
      if (last_bypass) return "bypass";
      return {
        $sformatf("key %032h rows %02h/%02h hit %0b%0b action %0d%s data %08h", last_match_key,
                  last_row_a, last_row_b, last_hit_a, last_hit_b, last_action,
                  last_action_valid ? "" : " (not valid)", last_data),
        $sformatf(" index %03h/%03h salu %08h/%08h", last_index[0], last_index[1],
                  last_salu_out[0], last_salu_out[1])
      };
    endfunction
  endclass

endpackage
