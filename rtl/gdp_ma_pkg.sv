// Gerlach-DPRS match-action stage types

package gdp_ma_pkg;

  import gdp_pkg::*;

  // Containers
  localparam int unsigned NUM_CONTAINERS = 96;
  localparam int unsigned CONT_W = 7;
  localparam int unsigned CONT_BASE_16 = 32;
  localparam int unsigned CONT_BASE_32 = 64;
  localparam int unsigned BYTE_BASE_16 = 32;
  localparam int unsigned BYTE_BASE_32 = 96;

  // Container map. Call these with constants only, so that the map folds away at elaboration.
  function automatic int unsigned container_bytes(int unsigned container);
    if (container < CONT_BASE_16) begin
      return 1;
    end else if (container < CONT_BASE_32) begin
      return 2;
    end
    return 4;
  endfunction

  // PHV byte that holds the most significant byte of a container
  function automatic int unsigned container_first_byte(int unsigned container);
    if (container < CONT_BASE_16) begin
      return container;
    end else if (container < CONT_BASE_32) begin
      return BYTE_BASE_16 + 2 * (container - CONT_BASE_16);
    end
    return BYTE_BASE_32 + 4 * (container - CONT_BASE_32);
  endfunction

  function automatic int unsigned byte_container(int unsigned byte_index);
    if (byte_index < BYTE_BASE_16) begin
      return byte_index;
    end else if (byte_index < BYTE_BASE_32) begin
      return CONT_BASE_16 + ((byte_index - BYTE_BASE_16) >> 1);
    end
    return CONT_BASE_32 + ((byte_index - BYTE_BASE_32) >> 2);
  endfunction

  // Position of a byte in its container, 0 for the least significant
  function automatic int unsigned byte_significance(int unsigned byte_index);
    int unsigned container;
    container = byte_container(byte_index);
    return container_bytes(container) - 1 - (byte_index - container_first_byte(container));
  endfunction

  // Key
  localparam int unsigned NUM_KEY_WORDS = 4;
  localparam int unsigned KEY_W = 32 * NUM_KEY_WORDS;

  // Match table
  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned NUM_ROWS = 256;
  localparam int unsigned ROW_IDX_W = 8;
  localparam int unsigned NUM_ACTIONS = 16;
  localparam int unsigned ACTION_IDX_W = 4;
  localparam int unsigned DATA_W = 32;

  // Register arrays
  localparam int unsigned NUM_ARRAYS = 2;
  localparam int unsigned ARRAY_DEPTH = 512;
  localparam int unsigned ARRAY_IDX_W = 9;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned WORD_W = 2 * HALF_W;

  // ALU operations
  localparam int unsigned NUM_OPS = 4;

  // Row and register hash generators, without the top term
  localparam logic [7:0] ROW_POLY_A = 8'h07;
  localparam logic [7:0] ROW_POLY_B = 8'h1D;
  localparam logic [8:0] REG_POLY_0 = 9'h011;
  localparam logic [8:0] REG_POLY_1 = 9'h111;

  // Cycles after admission
  localparam int unsigned CYC_ADMIT = 0;
  localparam int unsigned CYC_KEY = 1;
  localparam int unsigned CYC_HASH = 2;
  localparam int unsigned CYC_ROW_READ = 3;
  localparam int unsigned CYC_COMPARE = 4;
  localparam int unsigned CYC_ACTION_READ = 5;
  localparam int unsigned CYC_ARRAY_READ = 6;
  localparam int unsigned CYC_UPDATE = 7;
  localparam int unsigned CYC_WRITE_BACK = 8;
  localparam int unsigned LAST_CYC = CYC_WRITE_BACK;

  // Admission rhythm and register access
  localparam int unsigned SLOT_GAP = 2;
  localparam int unsigned RA_WAIT_SLOTS = 32;
  localparam int unsigned RA_WAIT_W = 6;

  // APB
  localparam logic [31:0] MA_ID_VALUE = 32'h474D_0001;
  localparam int unsigned CNT_W = 32;

  // Admission slot contents
  typedef enum logic [1:0] {
    SLOT_PHV       = 2'd0,
    SLOT_REG_READ  = 2'd1,
    SLOT_REG_WRITE = 2'd2
  } slot_kind_e;

  // Slot state at one cycle after admission, apply set for a PHV that passed the
  // gateway with its error flag clear
  typedef struct packed {
    logic       valid;
    slot_kind_e kind;
    logic       bank;
    logic       apply;
  } slot_t;

  // PHV metadata with the error flag
  typedef struct packed {
    logic                     error;
    logic [CSUM_W-1:0]        l4_sum;
    logic [CSUM_W-1:0]        l4_csum;
    logic [OFFSET_W-1:0]      offset;
    logic [PROG_IDX_W-1:0]    prog;
    logic [NUM_INSTANCES-1:0] bitmap;
  } ma_meta_t;

  // Configuration of one bank
  typedef struct packed {
    logic [NUM_KEY_WORDS-1:0][CONT_W-1:0] key_sel;
    logic [KEY_W-1:0]                     match_mask;
    logic [KEY_W-1:0]                     reg_mask;
    logic [NUM_INSTANCES-1:0]             gw_mask;
    logic [NUM_INSTANCES-1:0]             gw_value;
    logic [ACTION_IDX_W-1:0]              default_action;
    logic [DATA_W-1:0]                    default_data;
  } ma_cfg_t;

  // ALU operation codes
  typedef enum logic [2:0] {
    OP_SET = 3'd0,
    OP_ADD = 3'd1,
    OP_SUB = 3'd2,
    OP_AND = 3'd3,
    OP_OR  = 3'd4,
    OP_XOR = 3'd5
  } alu_opcode_e;

  // ALU source B
  typedef enum logic [1:0] {
    SRC_B_CONST = 2'd0,
    SRC_B_DATA  = 2'd1,
    SRC_B_SALU0 = 2'd2,
    SRC_B_SALU1 = 2'd3
  } src_b_e;

  // One ALU operation
  typedef struct packed {
    alu_opcode_e       op;
    logic [3:0]        byte_en;
    logic [CONT_W-1:0] dest;
    logic [CONT_W-1:0] src_a;
    src_b_e            src_b;
    logic [31:0]       constant;
  } alu_op_t;

  // Stateful index source
  typedef enum logic {
    INDEX_HASH = 1'b0,
    INDEX_DATA = 1'b1
  } index_src_e;

  // Stateful condition on lo against the operand
  typedef enum logic [2:0] {
    COND_ALWAYS = 3'd0,
    COND_EQ     = 3'd1,
    COND_NE     = 3'd2,
    COND_LT     = 3'd3,
    COND_GE     = 3'd4
  } cond_e;

  // Stateful operand source
  typedef enum logic [1:0] {
    OPND_CONT  = 2'd0,
    OPND_DATA  = 2'd1,
    OPND_CONST = 2'd2
  } opnd_src_e;

  // Update kinds of one half
  typedef enum logic [3:0] {
    UPD_KEEP  = 4'd0,
    UPD_SET   = 4'd1,
    UPD_ADD   = 4'd2,
    UPD_SUB   = 4'd3,
    UPD_INC   = 4'd4,
    UPD_MAX   = 4'd5,
    UPD_MIN   = 4'd6,
    UPD_OR    = 4'd7,
    UPD_CLEAR = 4'd8,
    UPD_CARRY = 4'd9
  } update_e;

  // Stateful output select
  typedef enum logic [2:0] {
    OUT_OLD_LO = 3'd0,
    OUT_OLD_HI = 3'd1,
    OUT_NEW_LO = 3'd2,
    OUT_NEW_HI = 3'd3,
    OUT_COND   = 3'd4
  } out_sel_e;

  // One stateful instruction
  typedef struct packed {
    logic              enable;
    index_src_e        index_src;
    cond_e             cond;
    opnd_src_e         opnd_src;
    logic [CONT_W-1:0] opnd_cont;
    out_sel_e          out_sel;
    update_e           lo_true;
    update_e           lo_false;
    update_e           hi_true;
    update_e           hi_false;
    logic [31:0]       constant;
  } salu_instr_t;

  // Action word
  typedef struct packed {
    salu_instr_t [NUM_ARRAYS-1:0] salu;
    logic [NUM_INSTANCES-1:0]     bitmap_set;
    logic [NUM_INSTANCES-1:0]     bitmap_clear;
    logic                         prog_en;
    logic [PROG_IDX_W-1:0]        prog;
    alu_op_t [NUM_OPS-1:0]        ops;
  } action_word_t;

  localparam int unsigned ACTION_WORD_W = $bits(action_word_t);
  localparam int unsigned ACTION_TABLE_DEPTH = NUM_BANKS * NUM_ACTIONS;
  localparam int unsigned ACTION_ADDR_W = 5;

  // Match row as stored in a way
  typedef struct packed {
    logic [KEY_W-1:0]        key;
    logic [ACTION_IDX_W-1:0] action;
    logic [DATA_W-1:0]       data;
  } row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  // Register access request, stable while the access is busy
  typedef struct packed {
    logic                   write;
    logic                   array;
    logic [ARRAY_IDX_W-1:0] index;
    logic [WORD_W-1:0]      wdata;
  } ra_req_t;

  // Counter and error events, one pulse each
  typedef struct packed {
    logic phv_in;
    logic hit;
    logic miss;
    logic bypass;
    logic dup_hit;
    logic no_action;
    logic input_error;
  } ma_event_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] MA_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] MA_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] MA_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] MA_ERR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] MA_CNT_IN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] MA_CNT_HIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] MA_CNT_MISS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] MA_CNT_BYPASS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] MA_KEY_SEL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] MA_GW_MASK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] MA_GW_VALUE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] MA_DEFAULT_ACTION = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] MA_DEFAULT_DATA = 12'h050;
  localparam logic [APB_ADDR_W-1:0] MA_MATCH_MASK0 = 12'h060;
  localparam logic [APB_ADDR_W-1:0] MA_REG_MASK0 = 12'h070;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_OP0 = 12'h100;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_CONST0 = 12'h104;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_META = 12'h120;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_SET = 12'h124;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_CLEAR = 12'h128;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_SALU0_CTRL = 12'h140;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_SALU0_UPDATE = 12'h144;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_SALU0_CONST = 12'h148;
  localparam logic [APB_ADDR_W-1:0] MA_ACT_CMD = 12'h160;
  localparam logic [APB_ADDR_W-1:0] MA_ROW_KEY0 = 12'h200;
  localparam logic [APB_ADDR_W-1:0] MA_ROW_ACTION = 12'h210;
  localparam logic [APB_ADDR_W-1:0] MA_ROW_DATA = 12'h214;
  localparam logic [APB_ADDR_W-1:0] MA_ROW_CMD = 12'h218;
  localparam logic [APB_ADDR_W-1:0] MA_RA_ADDR = 12'h300;
  localparam logic [APB_ADDR_W-1:0] MA_RA_WDATA_LO = 12'h304;
  localparam logic [APB_ADDR_W-1:0] MA_RA_WDATA_HI = 12'h308;
  localparam logic [APB_ADDR_W-1:0] MA_RA_RDATA_LO = 12'h30C;
  localparam logic [APB_ADDR_W-1:0] MA_RA_RDATA_HI = 12'h310;
  localparam logic [APB_ADDR_W-1:0] MA_RA_CMD = 12'h314;

  // Register strides
  localparam int unsigned ACT_OP_STRIDE = 8;
  localparam int unsigned ACT_SALU_STRIDE = 16;

endpackage
