// Parser register file and entry staging

module gdp_prs_apb_regs
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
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

    // Settings for the parse
    output logic                    o_enable,
    output start_t                  o_start,
    output logic   [PROG_IDX_W-1:0] o_default_prog,
    output logic   [PROG_IDX_W-1:0] o_error_prog,

    // TCAM
    output logic                     o_commit,
    output logic   [ENTRY_IDX_W-1:0] o_commit_idx,
    output entry_t                   o_commit_entry,
    output logic   [ENTRY_IDX_W-1:0] o_read_idx,
    input  entry_t                   i_read_entry,

    // Status and events
    input logic                        i_ingress_idle,
    input logic       [NUM_STAGES-1:0] i_stage_busy,
    input logic                        i_extract_busy,
    input logic                        i_csum_busy,
    input logic                        i_out_busy,
    input logic                        i_ingress_old_gen,
    input logic       [NUM_STAGES-1:0] i_old_gen,
    input logic                        i_pkt_in,
    // The first-beat event comes on its own port, so pkt_in of this one is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_event_t                  i_phv_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned REG_INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_COUNTERS = 3;

  // Byte offsets
  localparam logic [APB_ADDR_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFFSET_START = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_START_OFFSETS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PROGS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFFSET_ERR_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PKT_IN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PHV_OUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFFSET_ERRORS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CNT_CLEAR = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COMMIT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFFSET_READBACK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_VALUE0 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_VALUE1 = 12'h084;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_MASK0 = 12'h088;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_MASK1 = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_VALID = 12'h090;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_ACTION0 = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_ACTION1 = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_ACTION2 = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_ACTION3 = 12'h0AC;

  // Counter numbers, also the CNT_CLEAR bits
  localparam int unsigned CNT_PKT_IN = 0;
  localparam int unsigned CNT_PHV_OUT = 1;
  localparam int unsigned CNT_ERRORS = 2;

  // Key bits held in the low staging words
  localparam int unsigned KEY_LOW_W = 8 * NUM_KEY_BYTES;
  localparam int unsigned KEY_HIGH_W = KEY_W - KEY_LOW_W;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_START,
    SEL_START_OFFSETS,
    SEL_PROGS,
    SEL_ERR_STATUS,
    SEL_PKT_IN,
    SEL_PHV_OUT,
    SEL_ERRORS,
    SEL_CNT_CLEAR,
    SEL_COMMIT,
    SEL_READBACK,
    SEL_STAGE_VALUE0,
    SEL_STAGE_VALUE1,
    SEL_STAGE_MASK0,
    SEL_STAGE_MASK1,
    SEL_STAGE_VALID,
    SEL_STAGE_ACTION0,
    SEL_STAGE_ACTION1,
    SEL_STAGE_ACTION2,
    SEL_STAGE_ACTION3
  } reg_sel_e;

  // Access decode
  logic     [  REG_INDEX_W-1:0]                reg_index;
  reg_sel_e                                    reg_sel;
  logic                                        read_only;
  logic                                        decode_error;
  logic     [   APB_DATA_W-1:0]                read_data;
  logic     [   APB_DATA_W-1:0]                lane_mask;
  logic     [   APB_DATA_W-1:0]                merged;
  logic                                        setup;
  logic                                        access;
  logic                                        write_done;
  logic                                        command;
  logic                                        commit_request;
  logic                                        readback_request;

  // Response registers
  logic     [   APB_DATA_W-1:0]                prdata_r;
  logic     [   APB_DATA_W-1:0]                prdata_nxt;
  logic                                        pready_r;
  logic                                        pready_nxt;
  logic                                        pslverr_r;
  logic                                        pslverr_nxt;

  // Command sequencing
  logic                                        commit_pending_r;
  logic                                        commit_pending_nxt;
  logic     [  ENTRY_IDX_W-1:0]                entry_idx_r;
  logic     [  ENTRY_IDX_W-1:0]                entry_idx_nxt;
  logic                                        readback_load;

  // Settings
  logic                                        enable_r;
  logic                                        enable_nxt;
  logic                                        start_gen_r;
  logic                                        start_gen_nxt;
  logic     [      STATE_W-1:0]                start_state_r;
  logic     [      STATE_W-1:0]                start_state_nxt;
  logic     [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] start_off_r;
  logic     [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] start_off_nxt;
  logic     [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] active_off_r;
  logic     [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] active_off_nxt;
  logic     [   PROG_IDX_W-1:0]                default_prog_r;
  logic     [   PROG_IDX_W-1:0]                default_prog_nxt;
  logic     [   PROG_IDX_W-1:0]                error_prog_r;
  logic     [   PROG_IDX_W-1:0]                error_prog_nxt;

  // Status, errors and counters
  logic                                        idle;
  logic                                        drain;
  logic     [   CAUSE_BITS-1:0]                err_status_r;
  logic     [   CAUSE_BITS-1:0]                err_status_nxt;
  logic     [   CAUSE_BITS-1:0]                err_clear;
  logic     [ NUM_COUNTERS-1:0]                count_event;
  logic     [ NUM_COUNTERS-1:0]                count_clear;
  logic     [ NUM_COUNTERS-1:0][         31:0] count_r;
  logic     [ NUM_COUNTERS-1:0][         31:0] count_nxt;

  // Staged entry
  logic     [              3:0][         31:0] action_image;
  entry_t                                      stage_r;
  entry_t                                      stage_nxt;

  // Decode the register
  assign reg_index = i_paddr[APB_ADDR_W-1:2];

  always_comb begin
    reg_sel   = SEL_NONE;
    read_only = 1'b0;
    unique case (reg_index)
      OFFSET_ID[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_ID;
        read_only = 1'b1;
      end
      OFFSET_CTRL[APB_ADDR_W-1:2]: reg_sel = SEL_CTRL;
      OFFSET_STATUS[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_STATUS;
        read_only = 1'b1;
      end
      OFFSET_START[APB_ADDR_W-1:2]: reg_sel = SEL_START;
      OFFSET_START_OFFSETS[APB_ADDR_W-1:2]: reg_sel = SEL_START_OFFSETS;
      OFFSET_PROGS[APB_ADDR_W-1:2]: reg_sel = SEL_PROGS;
      OFFSET_ERR_STATUS[APB_ADDR_W-1:2]: reg_sel = SEL_ERR_STATUS;
      OFFSET_PKT_IN[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_PKT_IN;
        read_only = 1'b1;
      end
      OFFSET_PHV_OUT[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_PHV_OUT;
        read_only = 1'b1;
      end
      OFFSET_ERRORS[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_ERRORS;
        read_only = 1'b1;
      end
      OFFSET_CNT_CLEAR[APB_ADDR_W-1:2]: reg_sel = SEL_CNT_CLEAR;
      OFFSET_COMMIT[APB_ADDR_W-1:2]: reg_sel = SEL_COMMIT;
      OFFSET_READBACK[APB_ADDR_W-1:2]: reg_sel = SEL_READBACK;
      OFFSET_STAGE_VALUE0[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_VALUE0;
      OFFSET_STAGE_VALUE1[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_VALUE1;
      OFFSET_STAGE_MASK0[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_MASK0;
      OFFSET_STAGE_MASK1[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_MASK1;
      OFFSET_STAGE_VALID[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_VALID;
      OFFSET_STAGE_ACTION0[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_ACTION0;
      OFFSET_STAGE_ACTION1[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_ACTION1;
      OFFSET_STAGE_ACTION2[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_ACTION2;
      OFFSET_STAGE_ACTION3[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_ACTION3;
      default: reg_sel = SEL_NONE;
    endcase
  end

  assign decode_error = (reg_sel == SEL_NONE) | (i_pwrite & read_only);

  // Qualify the access
  assign setup = i_psel & ~i_penable;
  assign access = i_psel & i_penable;
  assign write_done = access & pready_r & i_pwrite;
  assign command = i_pwrite & i_pstrb[0];
  assign commit_request = command & (reg_sel == SEL_COMMIT);
  assign readback_request = command & (reg_sel == SEL_READBACK);

  // Read status
  assign idle = i_ingress_idle & ~|i_stage_busy & ~i_extract_busy & ~i_csum_busy & ~i_out_busy;
  assign drain = i_ingress_old_gen | (|i_old_gen);

  // Lay out the staged action words
  assign action_image[0] = {
    2'd0,
    stage_r.action.next_off[2],
    2'd0,
    stage_r.action.next_off[1],
    2'd0,
    stage_r.action.next_off[0],
    stage_r.action.next_state
  };

  assign action_image[1] = {
    7'd0,
    stage_r.action.done,
    4'd0,
    stage_r.action.len_mode,
    stage_r.action.len_sel,
    stage_r.action.len_const,
    2'd0,
    stage_r.action.next_off[3]
  };

  assign action_image[2] = {
    7'd0,
    stage_r.action.prog_en,
    stage_r.action.prog,
    3'd0,
    stage_r.action.ext_en,
    stage_r.action.ext_base,
    stage_r.action.inst_en,
    2'd0,
    stage_r.action.inst
  };

  assign action_image[3] = {
    stage_r.action.l4_proto,
    2'd0,
    stage_r.action.l4_csum_off,
    6'd0,
    stage_r.action.l4_udp_len,
    stage_r.action.l4_mark,
    6'd0,
    stage_r.action.ip_v6,
    stage_r.action.ip_mark
  };

  // Read data
  always_comb begin
    read_data = '0;
    unique case (reg_sel)
      SEL_ID: read_data = PRS_ID_VALUE;
      SEL_CTRL: read_data = {31'd0, enable_r};
      SEL_STATUS: read_data = {30'd0, drain, idle};
      SEL_START: read_data = {23'd0, start_gen_r, start_state_r};
      SEL_START_OFFSETS: begin
        read_data = {
          2'd0, start_off_r[3], 2'd0, start_off_r[2], 2'd0, start_off_r[1], 2'd0, start_off_r[0]
        };
      end
      SEL_PROGS: read_data = {20'd0, error_prog_r, 4'd0, default_prog_r};
      SEL_ERR_STATUS: read_data = {{(32 - CAUSE_BITS) {1'b0}}, err_status_r};
      SEL_PKT_IN: read_data = count_r[CNT_PKT_IN];
      SEL_PHV_OUT: read_data = count_r[CNT_PHV_OUT];
      SEL_ERRORS: read_data = count_r[CNT_ERRORS];
      SEL_STAGE_VALUE0: read_data = stage_r.value[KEY_LOW_W-1:0];
      SEL_STAGE_VALUE1: read_data = {{(32 - KEY_HIGH_W) {1'b0}}, stage_r.value[KEY_W-1:KEY_LOW_W]};
      SEL_STAGE_MASK0: read_data = stage_r.mask[KEY_LOW_W-1:0];
      SEL_STAGE_MASK1: read_data = {{(32 - KEY_HIGH_W) {1'b0}}, stage_r.mask[KEY_W-1:KEY_LOW_W]};
      SEL_STAGE_VALID: read_data = {31'd0, stage_r.valid};
      SEL_STAGE_ACTION0: read_data = action_image[0];
      SEL_STAGE_ACTION1: read_data = action_image[1];
      SEL_STAGE_ACTION2: read_data = action_image[2];
      SEL_STAGE_ACTION3: read_data = action_image[3];
      default: read_data = '0;
    endcase
  end

  // Merge the write data into the register image under the strobes
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      lane_mask[8*lane+:8] = {8{i_pstrb[lane]}};
    end
  end

  assign merged = (read_data & ~lane_mask) | (i_pwdata & lane_mask);

  // Load the response in the setup phase
  always_comb begin
    prdata_nxt  = prdata_r;
    pready_nxt  = 1'b1;
    pslverr_nxt = pslverr_r;
    if (setup) begin
      prdata_nxt  = read_data;
      pready_nxt  = ~commit_request;
      pslverr_nxt = decode_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pready_r  <= 1'b1;
      pslverr_r <= 1'b0;
    end else begin
      prdata_r  <= prdata_nxt;
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Respond from the registers. The reset gating of the ready is the one
  // path from an input to an APB output.
  assign o_prdata = prdata_r;
  assign o_pready = pready_r & i_rst_n;
  assign o_pslverr = pslverr_r;

  // Sequence COMMIT and READBACK
  // The TCAM writes the action in the COMMIT's last access cycle, so no later access meets it
  // pending.
  assign o_commit = commit_pending_r;
  assign commit_pending_nxt = setup & commit_request;
  assign entry_idx_nxt = setup ? i_pwdata[ENTRY_IDX_W-1:0] : entry_idx_r;
  assign readback_load = write_done & readback_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pending_r <= 1'b0;
      entry_idx_r      <= '0;
    end else begin
      commit_pending_r <= commit_pending_nxt;
      entry_idx_r      <= entry_idx_nxt;
    end
  end

  assign o_commit_idx = entry_idx_r;
  assign o_commit_entry = stage_r;
  assign o_read_idx = entry_idx_r;

  // Update the staged entry
  always_comb begin
    stage_nxt = stage_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_STAGE_VALUE0: stage_nxt.value[KEY_LOW_W-1:0] = merged;
        SEL_STAGE_VALUE1: stage_nxt.value[KEY_W-1:KEY_LOW_W] = merged[KEY_HIGH_W-1:0];
        SEL_STAGE_MASK0:  stage_nxt.mask[KEY_LOW_W-1:0] = merged;
        SEL_STAGE_MASK1:  stage_nxt.mask[KEY_W-1:KEY_LOW_W] = merged[KEY_HIGH_W-1:0];
        SEL_STAGE_VALID:  stage_nxt.valid = merged[0];
        SEL_STAGE_ACTION0: begin
          stage_nxt.action.next_state  = merged[7:0];
          stage_nxt.action.next_off[0] = merged[13:8];
          stage_nxt.action.next_off[1] = merged[21:16];
          stage_nxt.action.next_off[2] = merged[29:24];
        end
        SEL_STAGE_ACTION1: begin
          stage_nxt.action.next_off[3] = merged[5:0];
          stage_nxt.action.len_const   = merged[15:8];
          stage_nxt.action.len_sel     = merged[17:16];
          stage_nxt.action.len_mode    = len_mode_e'(merged[19:18]);
          stage_nxt.action.done        = merged[24];
        end
        SEL_STAGE_ACTION2: begin
          stage_nxt.action.inst     = merged[4:0];
          stage_nxt.action.inst_en  = merged[7];
          stage_nxt.action.ext_base = merged[15:8];
          stage_nxt.action.ext_en   = merged[16];
          stage_nxt.action.prog     = merged[23:20];
          stage_nxt.action.prog_en  = merged[24];
        end
        SEL_STAGE_ACTION3: begin
          stage_nxt.action.ip_mark     = merged[0];
          stage_nxt.action.ip_v6       = merged[1];
          stage_nxt.action.l4_mark     = merged[8];
          stage_nxt.action.l4_udp_len  = merged[9];
          stage_nxt.action.l4_csum_off = merged[21:16];
          stage_nxt.action.l4_proto    = merged[31:24];
        end
        default:          ;
      endcase
    end
    if (readback_load) begin
      stage_nxt = i_read_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage_nxt;
    end
  end

  // Update the settings
  always_comb begin
    enable_nxt       = enable_r;
    start_gen_nxt    = start_gen_r;
    start_state_nxt  = start_state_r;
    start_off_nxt    = start_off_r;
    active_off_nxt   = active_off_r;
    default_prog_nxt = default_prog_r;
    error_prog_nxt   = error_prog_r;
    if (write_done) begin
      unique case (reg_sel)
        SEL_CTRL: enable_nxt = merged[0];
        SEL_START: begin
          start_state_nxt = merged[7:0];
          start_gen_nxt   = merged[8];
          active_off_nxt  = start_off_r;
        end
        SEL_START_OFFSETS: begin
          start_off_nxt[0] = merged[5:0];
          start_off_nxt[1] = merged[13:8];
          start_off_nxt[2] = merged[21:16];
          start_off_nxt[3] = merged[29:24];
        end
        SEL_PROGS: begin
          default_prog_nxt = merged[3:0];
          error_prog_nxt   = merged[11:8];
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      start_gen_r    <= 1'b0;
      start_state_r  <= '0;
      start_off_r    <= '0;
      active_off_r   <= '0;
      default_prog_r <= '0;
      error_prog_r   <= '0;
    end else begin
      enable_r       <= enable_nxt;
      start_gen_r    <= start_gen_nxt;
      start_state_r  <= start_state_nxt;
      start_off_r    <= start_off_nxt;
      active_off_r   <= active_off_nxt;
      default_prog_r <= default_prog_nxt;
      error_prog_r   <= error_prog_nxt;
    end
  end

  assign o_enable = enable_r;
  assign o_start.gen = start_gen_r;
  assign o_start.state = start_state_r;
  assign o_start.off = active_off_r;
  assign o_default_prog = default_prog_r;
  assign o_error_prog = error_prog_r;

  // Set error causes, a set beats a clear in the same cycle
  assign err_clear = (write_done && (reg_sel == SEL_ERR_STATUS) && i_pstrb[0])
                   ? i_pwdata[CAUSE_BITS-1:0] : '0;
  assign err_status_nxt = (err_status_r & ~err_clear) | i_phv_event.cause;

  // Count events, a clear in the same cycle keeps the new event
  assign count_event[CNT_PKT_IN] = i_pkt_in;
  assign count_event[CNT_PHV_OUT] = i_phv_event.phv_out;
  assign count_event[CNT_ERRORS] = i_phv_event.err_pkt;
  assign count_clear = (write_done && command && (reg_sel == SEL_CNT_CLEAR))
                     ? i_pwdata[NUM_COUNTERS-1:0] : '0;

  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (count_clear[counter]) begin
        count_nxt[counter] = {31'd0, count_event[counter]};
      end else begin
        count_nxt[counter] = count_r[counter] + {31'd0, count_event[counter]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      count_r      <= '0;
    end else begin
      err_status_r <= err_status_nxt;
      count_r      <= count_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+4:0] request;

  assign request = {i_paddr, i_pwrite, i_pwdata, i_pstrb};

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

  property p_events_known;
    @(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_pkt_in, i_phv_event});
  endproperty
  // verilog_format: on

  property p_error_event_at_phv;
    @(posedge i_clk) disable iff (!i_rst_n)
      !i_phv_event.phv_out |-> !i_phv_event.err_pkt && (i_phv_event.cause == '0);
  endproperty

  property p_error_event_has_cause;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_phv_event.phv_out |-> i_phv_event.err_pkt == (|i_phv_event.cause);
  endproperty

  property p_wait_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) access && !o_pready |=> o_pready;
  endproperty

  property p_commit_in_wait;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit |-> access && !o_pready;
  endproperty

  property p_commit_then_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit |=> o_pready;
  endproperty

  property p_commit_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit;
  endproperty

  property p_no_error_in_wait;
    @(posedge i_clk) disable iff (!i_rst_n) access && !o_pready |-> !o_pslverr;
  endproperty

  property p_readback_after_action;
    @(posedge i_clk) disable iff (!i_rst_n) readback_load |-> !$past(
        o_commit
    );
  endproperty

  property p_command_error_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      access && o_pready && (commit_request || readback_request) |-> !o_pslverr;
  endproperty

  a_setup_then_access :
  assume property (p_setup_then_access);
  a_setup_holds_request :
  assume property (p_setup_holds_request);
  a_wait_holds_access :
  assume property (p_wait_holds_access);
  a_events_known :
  assume property (p_events_known);
  a_error_event_at_phv :
  assume property (p_error_event_at_phv);
  a_error_event_has_cause :
  assume property (p_error_event_has_cause);
  a_wait_one_cycle :
  assert property (p_wait_one_cycle);
  a_commit_in_wait :
  assert property (p_commit_in_wait);
  a_commit_then_ready :
  assert property (p_commit_then_ready);
  a_commit_spacing :
  assert property (p_commit_spacing);
  a_no_error_in_wait :
  assert property (p_no_error_in_wait);
  a_readback_after_action :
  assert property (p_readback_after_action);
  a_command_error_free :
  assert property (p_command_error_free);
`endif

endmodule
