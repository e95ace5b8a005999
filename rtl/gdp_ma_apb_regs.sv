// Match-action register file, banks and staging

module gdp_ma_apb_regs
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    // Bits 1:0 of the byte address select nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    // Protection is ignored by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Settings and banks
    output logic                    o_enable,
    output logic                    o_active_bank,
    output ma_cfg_t [NUM_BANKS-1:0] o_cfg,
    output logic                    o_clear,
    input  logic                    i_clearing,

    // Action table
    output logic                             o_act_commit,
    output logic         [ACTION_ADDR_W-1:0] o_act_addr,
    output action_word_t                     o_act_word,
    output logic                             o_act_valid,
    output logic                             o_act_read_req,
    input  logic                             i_act_read_done,
    input  action_word_t                     i_act_rd_word,
    input  logic                             i_act_rd_valid,

    // Match rows
    output logic                 o_row_req,
    output logic                 o_row_readback,
    output logic                 o_row_way,
    output logic [ROW_IDX_W-1:0] o_row_index,
    output row_t                 o_row_entry,
    output logic [NUM_BANKS-1:0] o_row_valid,
    input  logic                 i_row_done,
    input  row_t                 i_row_rd_entry,
    input  logic [NUM_BANKS-1:0] i_row_rd_valid,

    // Register access
    output logic                 o_ra_busy,
    output ra_req_t              o_ra_req,
    input  logic                 i_ra_done,
    input  logic    [WORD_W-1:0] i_ra_rdata,

    // Status and events
    input logic                 i_ingress_busy,
    input logic [NUM_BANKS-1:0] i_bank_busy,
    input logic                 i_out_busy,
    input logic                 i_ev_phv_in,
    input logic                 i_ev_bypass,
    input logic                 i_ev_input_error,
    input logic                 i_ev_hit,
    input logic                 i_ev_miss,
    input logic                 i_ev_dup_hit,
    input logic                 i_ev_no_action
);

  localparam int unsigned REG_INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned ITEM_W = 2;
  localparam int unsigned KEY_WORD_W = KEY_W / NUM_KEY_WORDS;
  localparam int unsigned NUM_COUNTERS = 4;
  localparam int unsigned NUM_ERRORS = 3;

  // Last register of each group
  localparam logic [APB_ADDR_W-1:0] MA_MATCH_MASK_LAST = MA_MATCH_MASK0 + 12'(4 * (NUM_KEY_WORDS - 1));
  localparam logic [APB_ADDR_W-1:0] MA_REG_MASK_LAST = MA_REG_MASK0 + 12'(4 * (NUM_KEY_WORDS - 1));
  localparam logic [APB_ADDR_W-1:0] MA_ACT_CONST_LAST = MA_ACT_CONST0 + 12'(ACT_OP_STRIDE * (NUM_OPS - 1));
  localparam logic [APB_ADDR_W-1:0] MA_ACT_SALU_LAST =
      MA_ACT_SALU0_CONST + 12'(ACT_SALU_STRIDE * (NUM_ARRAYS - 1));
  localparam logic [APB_ADDR_W-1:0] MA_ROW_KEY_LAST = MA_ROW_KEY0 + 12'(4 * (NUM_KEY_WORDS - 1));

  // Register numbers inside a stateful instruction's group
  localparam logic [1:0] SALU_CTRL_ITEM = 2'd0;
  localparam logic [1:0] SALU_UPDATE_ITEM = 2'd1;
  localparam logic [1:0] SALU_CONST_ITEM = 2'd2;

  // Counter numbers
  localparam int unsigned CNT_IN = 0;
  localparam int unsigned CNT_HIT = 1;
  localparam int unsigned CNT_MISS = 2;
  localparam int unsigned CNT_BYPASS = 3;

  // Field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SWAP = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned ERR_DUP_HIT = 0;
  localparam int unsigned ERR_NO_ACTION = 1;
  localparam int unsigned ERR_INPUT_ERROR = 2;
  localparam int unsigned ACT_META_VALID = 31;
  localparam int unsigned ACT_CMD_READBACK = 16;
  localparam int unsigned ROW_VALID_LSB = 8;
  localparam int unsigned ROW_CMD_WAY = 8;
  localparam int unsigned ROW_CMD_READBACK = 16;
  localparam int unsigned RA_ADDR_ARRAY = 16;
  localparam int unsigned RA_CMD_WRITE = 0;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_ERR_STATUS,
    SEL_COUNTER,
    SEL_KEY_SEL,
    SEL_GW_MASK,
    SEL_GW_VALUE,
    SEL_DEFAULT_ACTION,
    SEL_DEFAULT_DATA,
    SEL_MATCH_MASK,
    SEL_REG_MASK,
    SEL_ACT_OP,
    SEL_ACT_CONST,
    SEL_ACT_META,
    SEL_ACT_SET,
    SEL_ACT_CLEAR,
    SEL_SALU_CTRL,
    SEL_SALU_UPDATE,
    SEL_SALU_CONST,
    SEL_ACT_CMD,
    SEL_ROW_KEY,
    SEL_ROW_ACTION,
    SEL_ROW_DATA,
    SEL_ROW_CMD,
    SEL_RA_ADDR,
    SEL_RA_WDATA_LO,
    SEL_RA_WDATA_HI,
    SEL_RA_RDATA_LO,
    SEL_RA_RDATA_HI,
    SEL_RA_CMD
  } reg_sel_e;

  // Access decode
  logic         [  REG_INDEX_W-1:0]            reg_index;
  reg_sel_e                                    reg_sel;
  logic         [       ITEM_W-1:0]            item;
  logic         [       ITEM_W-1:0]            word_pos;
  logic                                        read_only;
  logic                                        full_strobe_only;
  logic                                        bank_register;
  logic                                        ra_register;
  logic                                        drain;
  logic                                        idle;
  logic                                        clear_allowed;
  logic                                        access_error;
  logic         [   APB_DATA_W-1:0]            read_data;
  logic         [   APB_DATA_W-1:0]            lane_mask;
  logic         [   APB_DATA_W-1:0]            merged;
  logic                                        setup;
  logic                                        access;
  logic                                        write_done;

  // Commands taken in the setup phase
  logic                                        command_ok;
  logic                                        act_commit_start;
  logic                                        act_read_start;
  logic                                        row_start;
  logic                                        clear_start;
  logic                                        row_commit_done;

  // Response registers
  logic         [   APB_DATA_W-1:0]            prdata_r;
  logic         [   APB_DATA_W-1:0]            prdata_nxt;
  logic                                        pready_r;
  logic                                        pready_nxt;
  logic                                        pslverr_r;
  logic                                        pslverr_nxt;

  // Control and banks
  logic                                        enable_r;
  logic                                        enable_nxt;
  logic                                        active_bank_r;
  logic                                        active_bank_nxt;
  logic                                        shadow;
  ma_cfg_t                                     shadow_cfg;
  ma_cfg_t      [    NUM_BANKS-1:0]            bank_r;
  ma_cfg_t      [    NUM_BANKS-1:0]            bank_nxt;
  logic                                        clear_r;

  // Action staging and commands
  action_word_t                                act_stage_r;
  action_word_t                                act_stage_nxt;
  logic                                        act_valid_r;
  logic                                        act_valid_nxt;
  logic                                        act_commit_r;
  logic         [ACTION_ADDR_W-1:0]            act_addr_r;
  logic         [ACTION_ADDR_W-1:0]            act_addr_nxt;
  logic                                        act_read_req_r;
  logic                                        act_read_req_nxt;
  logic                                        act_load_r;

  // Row staging and commands
  row_t                                        row_stage_r;
  row_t                                        row_stage_nxt;
  logic         [    NUM_BANKS-1:0]            row_valid_r;
  logic         [    NUM_BANKS-1:0]            row_valid_nxt;
  logic                                        row_req_r;
  logic                                        row_req_nxt;
  logic                                        row_readback_r;
  logic                                        row_way_r;
  logic         [    ROW_IDX_W-1:0]            row_index_r;
  logic                                        row_load_r;

  // Register access
  logic                                        ra_busy_r;
  logic                                        ra_busy_nxt;
  logic                                        ra_write_r;
  logic                                        ra_write_nxt;
  logic                                        ra_array_r;
  logic                                        ra_array_nxt;
  logic         [  ARRAY_IDX_W-1:0]            ra_index_r;
  logic         [  ARRAY_IDX_W-1:0]            ra_index_nxt;
  logic         [       WORD_W-1:0]            ra_wdata_r;
  logic         [       WORD_W-1:0]            ra_wdata_nxt;
  logic         [       WORD_W-1:0]            ra_rdata_r;
  logic         [       WORD_W-1:0]            ra_rdata_nxt;
  logic                                        ra_start;

  // Errors and counters
  logic         [   NUM_ERRORS-1:0]            err_status_r;
  logic         [   NUM_ERRORS-1:0]            err_set;
  logic         [   NUM_ERRORS-1:0]            err_clear;
  logic         [ NUM_COUNTERS-1:0]            count_event;
  logic         [ NUM_COUNTERS-1:0][CNT_W-1:0] count_r;
  logic         [ NUM_COUNTERS-1:0][CNT_W-1:0] count_nxt;

  // Decode the register
  assign reg_index = i_paddr[APB_ADDR_W-1:2];

  always_comb begin
    reg_sel = SEL_NONE;
    item    = reg_index[ITEM_W-1:0];
    unique case (reg_index) inside
      MA_ID[APB_ADDR_W-1:2]: reg_sel = SEL_ID;
      MA_CTRL[APB_ADDR_W-1:2]: reg_sel = SEL_CTRL;
      MA_STATUS[APB_ADDR_W-1:2]: reg_sel = SEL_STATUS;
      MA_ERR_STATUS[APB_ADDR_W-1:2]: reg_sel = SEL_ERR_STATUS;
      [MA_CNT_IN[APB_ADDR_W-1:2] : MA_CNT_BYPASS[APB_ADDR_W-1:2]]: reg_sel = SEL_COUNTER;
      MA_KEY_SEL[APB_ADDR_W-1:2]: reg_sel = SEL_KEY_SEL;
      MA_GW_MASK[APB_ADDR_W-1:2]: reg_sel = SEL_GW_MASK;
      MA_GW_VALUE[APB_ADDR_W-1:2]: reg_sel = SEL_GW_VALUE;
      MA_DEFAULT_ACTION[APB_ADDR_W-1:2]: reg_sel = SEL_DEFAULT_ACTION;
      MA_DEFAULT_DATA[APB_ADDR_W-1:2]: reg_sel = SEL_DEFAULT_DATA;
      [MA_MATCH_MASK0[APB_ADDR_W-1:2] : MA_MATCH_MASK_LAST[APB_ADDR_W-1:2]]: begin
        reg_sel = SEL_MATCH_MASK;
      end
      [MA_REG_MASK0[APB_ADDR_W-1:2] : MA_REG_MASK_LAST[APB_ADDR_W-1:2]]: reg_sel = SEL_REG_MASK;
      [MA_ACT_OP0[APB_ADDR_W-1:2] : MA_ACT_CONST_LAST[APB_ADDR_W-1:2]]: begin
        reg_sel = reg_index[0] ? SEL_ACT_CONST : SEL_ACT_OP;
        item    = reg_index[ITEM_W:1];
      end
      MA_ACT_META[APB_ADDR_W-1:2]: reg_sel = SEL_ACT_META;
      MA_ACT_SET[APB_ADDR_W-1:2]: reg_sel = SEL_ACT_SET;
      MA_ACT_CLEAR[APB_ADDR_W-1:2]: reg_sel = SEL_ACT_CLEAR;
      [MA_ACT_SALU0_CTRL[APB_ADDR_W-1:2] : MA_ACT_SALU_LAST[APB_ADDR_W-1:2]]: begin
        item = ITEM_W'(reg_index[2]);
        unique case (reg_index[1:0])
          SALU_CTRL_ITEM: reg_sel = SEL_SALU_CTRL;
          SALU_UPDATE_ITEM: reg_sel = SEL_SALU_UPDATE;
          SALU_CONST_ITEM: reg_sel = SEL_SALU_CONST;
          default: reg_sel = SEL_NONE;
        endcase
      end
      MA_ACT_CMD[APB_ADDR_W-1:2]: reg_sel = SEL_ACT_CMD;
      [MA_ROW_KEY0[APB_ADDR_W-1:2] : MA_ROW_KEY_LAST[APB_ADDR_W-1:2]]: reg_sel = SEL_ROW_KEY;
      MA_ROW_ACTION[APB_ADDR_W-1:2]: reg_sel = SEL_ROW_ACTION;
      MA_ROW_DATA[APB_ADDR_W-1:2]: reg_sel = SEL_ROW_DATA;
      MA_ROW_CMD[APB_ADDR_W-1:2]: reg_sel = SEL_ROW_CMD;
      MA_RA_ADDR[APB_ADDR_W-1:2]: reg_sel = SEL_RA_ADDR;
      MA_RA_WDATA_LO[APB_ADDR_W-1:2]: reg_sel = SEL_RA_WDATA_LO;
      MA_RA_WDATA_HI[APB_ADDR_W-1:2]: reg_sel = SEL_RA_WDATA_HI;
      MA_RA_RDATA_LO[APB_ADDR_W-1:2]: reg_sel = SEL_RA_RDATA_LO;
      MA_RA_RDATA_HI[APB_ADDR_W-1:2]: reg_sel = SEL_RA_RDATA_HI;
      MA_RA_CMD[APB_ADDR_W-1:2]: reg_sel = SEL_RA_CMD;
      default: reg_sel = SEL_NONE;
    endcase
  end

  // Key word w sits at the top of the key for w = 0
  assign word_pos = ITEM_W'(NUM_KEY_WORDS - 1) - item;

  // Classify the register
  assign read_only = reg_sel inside {SEL_ID, SEL_STATUS, SEL_COUNTER, SEL_RA_RDATA_LO, SEL_RA_RDATA_HI};
  assign full_strobe_only = reg_sel inside {SEL_CTRL, SEL_ERR_STATUS, SEL_ACT_CMD, SEL_ROW_CMD, SEL_RA_CMD};
  assign bank_register = reg_sel inside {SEL_KEY_SEL, SEL_GW_MASK, SEL_GW_VALUE, SEL_DEFAULT_ACTION,
      SEL_DEFAULT_DATA, SEL_MATCH_MASK, SEL_REG_MASK};
  assign ra_register = reg_sel inside {SEL_RA_ADDR, SEL_RA_WDATA_LO, SEL_RA_WDATA_HI, SEL_RA_CMD};

  // Read status
  assign drain = i_bank_busy[~active_bank_r];
  assign idle = ~i_ingress_busy & ~i_out_busy;
  assign clear_allowed = ~enable_r & ~i_pwdata[CTRL_ENABLE] & idle & ~ra_busy_r & ~i_clearing;

  // Refuse the access. DRAIN can only fall between the setup and the access cycle, because
  // no PHV of the shadow bank is accepted without a SWAP, so the setup decision holds.
  always_comb begin
    access_error = reg_sel == SEL_NONE;
    if (i_pwrite) begin
      if (read_only) begin
        access_error = 1'b1;
      end
      if (full_strobe_only && (i_pstrb != 4'hF)) begin
        access_error = 1'b1;
      end
      if (bank_register && drain) begin
        access_error = 1'b1;
      end
      if ((reg_sel == SEL_ACT_CMD) && !i_pwdata[ACT_CMD_READBACK] && drain) begin
        access_error = 1'b1;
      end
      if ((reg_sel == SEL_CTRL) && i_pwdata[CTRL_CLEAR] && !clear_allowed) begin
        access_error = 1'b1;
      end
      if (ra_register && ra_busy_r) begin
        access_error = 1'b1;
      end
    end
  end

  // Read data
  assign shadow = ~active_bank_r;
  assign shadow_cfg = bank_r[shadow];

  always_comb begin
    read_data = '0;
    unique case (reg_sel)
      SEL_ID:             read_data = MA_ID_VALUE;
      SEL_CTRL:           read_data[CTRL_ENABLE] = enable_r;
      SEL_STATUS:         read_data = {27'd0, ra_busy_r, idle, i_clearing, drain, active_bank_r};
      SEL_ERR_STATUS:     read_data = {{(APB_DATA_W - NUM_ERRORS) {1'b0}}, err_status_r};
      SEL_COUNTER:        read_data = count_r[item];
      SEL_KEY_SEL: begin
        for (int unsigned word = 0; word < NUM_KEY_WORDS; word++) begin
          read_data[8*word+:CONT_W] = shadow_cfg.key_sel[word];
        end
      end
      SEL_GW_MASK:        read_data = shadow_cfg.gw_mask;
      SEL_GW_VALUE:       read_data = shadow_cfg.gw_value;
      SEL_DEFAULT_ACTION: read_data[ACTION_IDX_W-1:0] = shadow_cfg.default_action;
      SEL_DEFAULT_DATA:   read_data = shadow_cfg.default_data;
      SEL_MATCH_MASK:     read_data = shadow_cfg.match_mask[KEY_WORD_W*word_pos+:KEY_WORD_W];
      SEL_REG_MASK:       read_data = shadow_cfg.reg_mask[KEY_WORD_W*word_pos+:KEY_WORD_W];
      SEL_ACT_OP: begin
        read_data[2:0]   = act_stage_r.ops[item].op;
        read_data[7:4]   = act_stage_r.ops[item].byte_en;
        read_data[14:8]  = act_stage_r.ops[item].dest;
        read_data[22:16] = act_stage_r.ops[item].src_a;
        read_data[25:24] = act_stage_r.ops[item].src_b;
      end
      SEL_ACT_CONST:      read_data = act_stage_r.ops[item].constant;
      SEL_ACT_META: begin
        read_data[0] = act_stage_r.prog_en;
        read_data[7:4] = act_stage_r.prog;
        read_data[ACT_META_VALID] = act_valid_r;
      end
      SEL_ACT_SET:        read_data = act_stage_r.bitmap_set;
      SEL_ACT_CLEAR:      read_data = act_stage_r.bitmap_clear;
      SEL_SALU_CTRL: begin
        read_data[0]     = act_stage_r.salu[item[0]].enable;
        read_data[1]     = act_stage_r.salu[item[0]].index_src;
        read_data[6:4]   = act_stage_r.salu[item[0]].cond;
        read_data[9:8]   = act_stage_r.salu[item[0]].opnd_src;
        read_data[22:16] = act_stage_r.salu[item[0]].opnd_cont;
        read_data[26:24] = act_stage_r.salu[item[0]].out_sel;
      end
      SEL_SALU_UPDATE: begin
        read_data[3:0]   = act_stage_r.salu[item[0]].lo_true;
        read_data[7:4]   = act_stage_r.salu[item[0]].lo_false;
        read_data[11:8]  = act_stage_r.salu[item[0]].hi_true;
        read_data[15:12] = act_stage_r.salu[item[0]].hi_false;
      end
      SEL_SALU_CONST:     read_data = act_stage_r.salu[item[0]].constant;
      SEL_ROW_KEY:        read_data = row_stage_r.key[KEY_WORD_W*word_pos+:KEY_WORD_W];
      SEL_ROW_ACTION: begin
        read_data[ACTION_IDX_W-1:0] = row_stage_r.action;
        read_data[ROW_VALID_LSB+:NUM_BANKS] = row_valid_r;
      end
      SEL_ROW_DATA:       read_data = row_stage_r.data;
      SEL_RA_ADDR: begin
        read_data[ARRAY_IDX_W-1:0] = ra_index_r;
        read_data[RA_ADDR_ARRAY]   = ra_array_r;
      end
      SEL_RA_WDATA_LO:    read_data = ra_wdata_r[HALF_W-1:0];
      SEL_RA_WDATA_HI:    read_data = ra_wdata_r[WORD_W-1:HALF_W];
      SEL_RA_RDATA_LO:    read_data = ra_rdata_r[HALF_W-1:0];
      SEL_RA_RDATA_HI:    read_data = ra_rdata_r[WORD_W-1:HALF_W];
      default:            read_data = '0;
    endcase
  end

  // Merge the write data into the register image under the strobes
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      lane_mask[8*lane+:8] = {8{i_pstrb[lane]}};
    end
  end

  assign merged = (read_data & ~lane_mask) | (i_pwdata & lane_mask);

  // Qualify the access
  assign setup = i_psel & ~i_penable;
  assign access = i_psel & i_penable;
  assign write_done = access & pready_r & ~pslverr_r & i_pwrite;

  // Take the commands in the setup phase
  assign command_ok = setup & i_pwrite & ~access_error;
  assign act_commit_start = command_ok & (reg_sel == SEL_ACT_CMD) & ~i_pwdata[ACT_CMD_READBACK];
  assign act_read_start = command_ok & (reg_sel == SEL_ACT_CMD) & i_pwdata[ACT_CMD_READBACK];
  assign row_start = command_ok & (reg_sel == SEL_ROW_CMD);
  assign clear_start = command_ok & (reg_sel == SEL_CTRL) & i_pwdata[CTRL_CLEAR];
  assign row_commit_done = row_req_r & ~row_readback_r & i_row_done;

  // Load the response in the setup phase and end a wait after the write or the load
  always_comb begin
    prdata_nxt  = prdata_r;
    pready_nxt  = act_load_r | row_load_r | row_commit_done;
    pslverr_nxt = 1'b0;
    if (setup) begin
      prdata_nxt  = read_data;
      pready_nxt  = ~act_read_start & ~row_start;
      pslverr_nxt = access_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
    end else begin
      prdata_r  <= prdata_nxt;
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Respond from the registers. The reset gating of the ready is the one
  // path from an input to an APB output.
  assign o_prdata  = prdata_r;
  assign o_pready  = pready_r & i_rst_n;
  assign o_pslverr = pslverr_r;

  // Update CTRL and the banks
  always_comb begin
    enable_nxt      = enable_r;
    active_bank_nxt = active_bank_r;
    bank_nxt        = bank_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_CTRL: begin
          enable_nxt      = i_pwdata[CTRL_ENABLE];
          active_bank_nxt = active_bank_r ^ i_pwdata[CTRL_SWAP];
        end
        SEL_KEY_SEL: begin
          for (int unsigned word = 0; word < NUM_KEY_WORDS; word++) begin
            bank_nxt[shadow].key_sel[word] = merged[8*word+:CONT_W];
          end
        end
        SEL_GW_MASK: bank_nxt[shadow].gw_mask = merged;
        SEL_GW_VALUE: bank_nxt[shadow].gw_value = merged;
        SEL_DEFAULT_ACTION: bank_nxt[shadow].default_action = merged[ACTION_IDX_W-1:0];
        SEL_DEFAULT_DATA: bank_nxt[shadow].default_data = merged;
        SEL_MATCH_MASK: bank_nxt[shadow].match_mask[KEY_WORD_W*word_pos+:KEY_WORD_W] = merged;
        SEL_REG_MASK: bank_nxt[shadow].reg_mask[KEY_WORD_W*word_pos+:KEY_WORD_W] = merged;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      active_bank_r <= 1'b0;
      bank_r        <= '0;
      clear_r       <= 1'b0;
    end else begin
      enable_r      <= enable_nxt;
      active_bank_r <= active_bank_nxt;
      bank_r        <= bank_nxt;
      clear_r       <= clear_start;
    end
  end

  assign o_enable      = enable_r;
  assign o_active_bank = active_bank_r;
  assign o_cfg         = bank_r;
  assign o_clear       = clear_r;

  // Stage the action word
  always_comb begin
    act_stage_nxt = act_stage_r;
    act_valid_nxt = act_valid_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_ACT_OP: begin
          act_stage_nxt.ops[item].op      = alu_opcode_e'(merged[2:0]);
          act_stage_nxt.ops[item].byte_en = merged[7:4];
          act_stage_nxt.ops[item].dest    = merged[14:8];
          act_stage_nxt.ops[item].src_a   = merged[22:16];
          act_stage_nxt.ops[item].src_b   = src_b_e'(merged[25:24]);
        end
        SEL_ACT_CONST:  act_stage_nxt.ops[item].constant = merged;
        SEL_ACT_META: begin
          act_stage_nxt.prog_en = merged[0];
          act_stage_nxt.prog    = merged[7:4];
          act_valid_nxt         = merged[ACT_META_VALID];
        end
        SEL_ACT_SET:    act_stage_nxt.bitmap_set = merged;
        SEL_ACT_CLEAR:  act_stage_nxt.bitmap_clear = merged;
        SEL_SALU_CTRL: begin
          act_stage_nxt.salu[item[0]].enable    = merged[0];
          act_stage_nxt.salu[item[0]].index_src = index_src_e'(merged[1]);
          act_stage_nxt.salu[item[0]].cond      = cond_e'(merged[6:4]);
          act_stage_nxt.salu[item[0]].opnd_src  = opnd_src_e'(merged[9:8]);
          act_stage_nxt.salu[item[0]].opnd_cont = merged[22:16];
          act_stage_nxt.salu[item[0]].out_sel   = out_sel_e'(merged[26:24]);
        end
        SEL_SALU_UPDATE: begin
          act_stage_nxt.salu[item[0]].lo_true  = update_e'(merged[3:0]);
          act_stage_nxt.salu[item[0]].lo_false = update_e'(merged[7:4]);
          act_stage_nxt.salu[item[0]].hi_true  = update_e'(merged[11:8]);
          act_stage_nxt.salu[item[0]].hi_false = update_e'(merged[15:12]);
        end
        SEL_SALU_CONST: act_stage_nxt.salu[item[0]].constant = merged;
        default:        ;
      endcase
    end
    if (act_load_r) begin
      act_stage_nxt = i_act_rd_word;
      act_valid_nxt = i_act_rd_valid;
    end
  end

  // Sequence action COMMIT and READBACK
  assign act_addr_nxt = (act_commit_start | act_read_start) ?
      {shadow, i_pwdata[ACTION_IDX_W-1:0]} : act_addr_r;
  assign act_read_req_nxt = act_read_start | (act_read_req_r & ~i_act_read_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_stage_r    <= '0;
      act_valid_r    <= 1'b0;
      act_commit_r   <= 1'b0;
      act_addr_r     <= '0;
      act_read_req_r <= 1'b0;
      act_load_r     <= 1'b0;
    end else begin
      act_stage_r    <= act_stage_nxt;
      act_valid_r    <= act_valid_nxt;
      act_commit_r   <= act_commit_start;
      act_addr_r     <= act_addr_nxt;
      act_read_req_r <= act_read_req_nxt;
      act_load_r     <= act_read_req_r & i_act_read_done;
    end
  end

  assign o_act_commit   = act_commit_r;
  assign o_act_addr     = act_addr_r;
  assign o_act_word     = act_stage_r;
  assign o_act_valid    = act_valid_r;
  assign o_act_read_req = act_read_req_r;

  // Stage the row
  always_comb begin
    row_stage_nxt = row_stage_r;
    row_valid_nxt = row_valid_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_ROW_KEY:  row_stage_nxt.key[KEY_WORD_W*word_pos+:KEY_WORD_W] = merged;
        SEL_ROW_ACTION: begin
          row_stage_nxt.action = merged[ACTION_IDX_W-1:0];
          row_valid_nxt        = merged[ROW_VALID_LSB+:NUM_BANKS];
        end
        SEL_ROW_DATA: row_stage_nxt.data = merged;
        default:      ;
      endcase
    end
    if (row_load_r) begin
      row_stage_nxt = i_row_rd_entry;
      row_valid_nxt = i_row_rd_valid;
    end
  end

  // Sequence row COMMIT and READBACK
  assign row_req_nxt = row_start | (row_req_r & ~i_row_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_stage_r    <= '0;
      row_valid_r    <= '0;
      row_req_r      <= 1'b0;
      row_readback_r <= 1'b0;
      row_way_r      <= 1'b0;
      row_index_r    <= '0;
      row_load_r     <= 1'b0;
    end else begin
      row_stage_r <= row_stage_nxt;
      row_valid_r <= row_valid_nxt;
      row_req_r   <= row_req_nxt;
      if (row_start) begin
        row_readback_r <= i_pwdata[ROW_CMD_READBACK];
        row_way_r      <= i_pwdata[ROW_CMD_WAY];
        row_index_r    <= i_pwdata[ROW_IDX_W-1:0];
      end
      row_load_r <= row_req_r & row_readback_r & i_row_done;
    end
  end

  assign o_row_req      = row_req_r;
  assign o_row_readback = row_readback_r;
  assign o_row_way      = row_way_r;
  assign o_row_index    = row_index_r;
  assign o_row_entry    = row_stage_r;
  assign o_row_valid    = row_valid_r;

  // Stage the register access and collect its result
  assign ra_start       = write_done & (reg_sel == SEL_RA_CMD);

  always_comb begin
    ra_array_nxt = ra_array_r;
    ra_index_nxt = ra_index_r;
    ra_wdata_nxt = ra_wdata_r;
    ra_write_nxt = ra_write_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_RA_ADDR: begin
          ra_index_nxt = merged[ARRAY_IDX_W-1:0];
          ra_array_nxt = merged[RA_ADDR_ARRAY];
        end
        SEL_RA_WDATA_LO: ra_wdata_nxt[HALF_W-1:0] = merged;
        SEL_RA_WDATA_HI: ra_wdata_nxt[WORD_W-1:HALF_W] = merged;
        SEL_RA_CMD: ra_write_nxt = i_pwdata[RA_CMD_WRITE];
        default: ;
      endcase
    end
  end

  assign ra_busy_nxt  = ra_start | (ra_busy_r & ~i_ra_done);
  assign ra_rdata_nxt = (i_ra_done && !ra_write_r) ? i_ra_rdata : ra_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_busy_r  <= 1'b0;
      ra_write_r <= 1'b0;
      ra_array_r <= 1'b0;
      ra_index_r <= '0;
      ra_wdata_r <= '0;
      ra_rdata_r <= '0;
    end else begin
      ra_busy_r  <= ra_busy_nxt;
      ra_write_r <= ra_write_nxt;
      ra_array_r <= ra_array_nxt;
      ra_index_r <= ra_index_nxt;
      ra_wdata_r <= ra_wdata_nxt;
      ra_rdata_r <= ra_rdata_nxt;
    end
  end

  assign o_ra_busy = ra_busy_r;
  assign o_ra_req.write = ra_write_r;
  assign o_ra_req.array = ra_array_r;
  assign o_ra_req.index = ra_index_r;
  assign o_ra_req.wdata = ra_wdata_r;

  // Set error bits, a new event beats a clear in the same cycle
  assign err_set[ERR_DUP_HIT] = i_ev_dup_hit;
  assign err_set[ERR_NO_ACTION] = i_ev_no_action;
  assign err_set[ERR_INPUT_ERROR] = i_ev_input_error;
  assign err_clear = (write_done && (reg_sel == SEL_ERR_STATUS)) ? i_pwdata[NUM_ERRORS-1:0] : '0;

  // Count events
  assign count_event[CNT_IN] = i_ev_phv_in;
  assign count_event[CNT_HIT] = i_ev_hit;
  assign count_event[CNT_MISS] = i_ev_miss;
  assign count_event[CNT_BYPASS] = i_ev_bypass;

  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      count_nxt[counter] = count_r[counter] + CNT_W'(count_event[counter]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      count_r      <= '0;
    end else begin
      err_status_r <= (err_status_r & ~err_clear) | err_set;
      count_r      <= count_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+4:0] request;
  logic [ROW_IDX_W+ROW_W+NUM_BANKS+1:0] row_command;

  assign request = {i_paddr, i_pwrite, i_pwdata, i_pstrb};
  assign row_command = {o_row_readback, o_row_way, o_row_index, o_row_entry, o_row_valid};

  property p_setup_then_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty

  // Keep the formatter from splitting the system calls below
  // verilog_format: off
  property p_setup_holds_request;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(request);
  endproperty

  property p_wait_holds_access;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(request);
  endproperty

  property p_inputs_known;
    @(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_psel, i_act_read_done, i_row_done, i_ra_done, i_ingress_busy, i_bank_busy,
                   i_out_busy, i_clearing, i_ev_phv_in, i_ev_bypass, i_ev_input_error, i_ev_hit,
                   i_ev_miss, i_ev_dup_hit, i_ev_no_action});
  endproperty

  property p_row_command_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      $past(o_row_req) && o_row_req |-> $stable(row_command);
  endproperty

  property p_act_address_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      $past(o_act_read_req) && o_act_read_req |-> $stable(o_act_addr);
  endproperty

  property p_ra_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) $past(o_ra_busy) && o_ra_busy |-> $stable(o_ra_req);
  endproperty
  // verilog_format: on

  property p_act_done_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_act_read_done |-> o_act_read_req;
  endproperty

  property p_row_done_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_row_done |-> o_row_req;
  endproperty

  property p_ra_done_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_ra_done |-> o_ra_busy;
  endproperty

  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable;
  endproperty

  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready;
  endproperty

  property p_act_request_drops;
    @(posedge i_clk) disable iff (!i_rst_n) o_act_read_req && i_act_read_done |=> !o_act_read_req;
  endproperty

  property p_row_request_drops;
    @(posedge i_clk) disable iff (!i_rst_n) o_row_req && i_row_done |=> !o_row_req;
  endproperty

  property p_requests_in_access;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_act_read_req || o_row_req |-> i_psel && i_penable && !o_pready;
  endproperty

  property p_one_request;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_act_read_req && o_row_req);
  endproperty

  property p_pulse_completes_access;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_act_commit || o_clear |-> i_psel && i_penable && o_pready && !o_pslverr;
  endproperty

  property p_commit_not_draining;
    @(posedge i_clk) disable iff (!i_rst_n) o_act_commit |-> !drain;
  endproperty

  property p_bank_write_not_draining;
    @(posedge i_clk) disable iff (!i_rst_n) write_done && bank_register |-> !drain;
  endproperty

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_clear |-> !o_enable && !o_ra_busy;
  endproperty

  a_setup_then_access :
  assume property (p_setup_then_access);
  a_setup_holds_request :
  assume property (p_setup_holds_request);
  a_wait_holds_access :
  assume property (p_wait_holds_access);
  a_inputs_known :
  assume property (p_inputs_known);
  a_act_done_requested :
  assume property (p_act_done_requested);
  a_row_done_requested :
  assume property (p_row_done_requested);
  a_ra_done_busy :
  assume property (p_ra_done_busy);
  a_ready_in_access :
  assert property (p_ready_in_access);
  a_error_with_ready :
  assert property (p_error_with_ready);
  a_act_request_drops :
  assert property (p_act_request_drops);
  a_row_request_drops :
  assert property (p_row_request_drops);
  a_row_command_stable :
  assert property (p_row_command_stable);
  a_act_address_stable :
  assert property (p_act_address_stable);
  a_ra_request_stable :
  assert property (p_ra_request_stable);
  a_requests_in_access :
  assert property (p_requests_in_access);
  a_one_request :
  assert property (p_one_request);
  a_pulse_completes_access :
  assert property (p_pulse_completes_access);
  a_commit_not_draining :
  assert property (p_commit_not_draining);
  a_bank_write_not_draining :
  assert property (p_bank_write_not_draining);
  a_clear_when_idle :
  assert property (p_clear_when_idle);
`endif

endmodule
