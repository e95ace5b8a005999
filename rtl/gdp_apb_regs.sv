// Register file and program staging

module gdp_apb_regs
  import gdp_pkg::*;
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
    // Bits 31, 23 and 15 belong to no field
    input  logic [APB_DATA_W-1:0] i_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           3:0] i_pstrb,
    // Protection is ignored by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Settings for the packet pipeline
    output logic                                o_enable,
    output logic [MAX_LEN_W-1:0]                o_max_len,
    output logic                                o_active_bank,
    output logic [NUM_BANKS-1:0][NUM_PROGS-1:0] o_prog_valid,

    // Program table
    output logic                     o_rb_hold,
    output logic                     o_rb_en,
    output logic  [TABLE_ADDR_W-1:0] o_rb_addr,
    input  prog_t                    i_rb_prog,
    output logic                     o_wr_en,
    output logic  [TABLE_ADDR_W-1:0] o_wr_addr,
    output prog_t                    o_wr_prog,

    // Events and status
    input logic         i_pkt_in,
    input frame_event_t i_frame_event,
    input logic         i_idle
);

  localparam int unsigned REG_INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned STAGE_LEN_W = 7;
  localparam int unsigned NUM_COUNTERS = 5;
  localparam int unsigned COUNTER_SEL_W = $clog2(NUM_COUNTERS);
  localparam int unsigned MAX_SLOT_LEN = 64;

  // Slot lengths in bytes that the commit rules accept
  localparam logic [STAGE_LEN_W-1:0] IP4_LEN_MIN = STAGE_LEN_W'(20);
  localparam logic [STAGE_LEN_W-1:0] IP4_LEN_MAX = STAGE_LEN_W'(60);
  localparam logic [STAGE_LEN_W-1:0] UDP_LEN_MIN = STAGE_LEN_W'(8);
  localparam logic [STAGE_LEN_W-1:0] PH_IPV4_LEN_MIN = STAGE_LEN_W'(20);
  localparam logic [STAGE_LEN_W-1:0] PH_IPV6_LEN_MIN = STAGE_LEN_W'(40);

  // Byte offsets
  localparam logic [APB_ADDR_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFFSET_SWAP = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_MAX_LEN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFFSET_ERR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PROG_VALID = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PKT_IN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFFSET_PKT_OUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFFSET_ERRORS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] OFFSET_TRUNCS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_DROPS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFFSET_CNT_CLEAR = 12'h034;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COMMIT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFFSET_READBACK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_SLOT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STAGE_POLICY = 12'h180;

  // Counter numbers, also the CNT_CLEAR bit and the word offset from PKT_IN
  localparam int unsigned CNT_PKT_IN = 0;
  localparam int unsigned CNT_PKT_OUT = 1;
  localparam int unsigned CNT_ERRORS = 2;
  localparam int unsigned CNT_TRUNCS = 3;
  localparam int unsigned CNT_DROPS = 4;

  // Staged slot with LEN as written, so that the check sees 0 and 65 to 127
  typedef struct packed {
    logic                   pop;
    logic                   push;
    logic [SLOT_W-1:0]      index;
    logic [STAGE_LEN_W-1:0] len;
    logic [PHV_ADDR_W-1:0]  base;
  } stage_slot_t;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_SWAP,
    SEL_MAX_LEN,
    SEL_ERR_STATUS,
    SEL_PROG_VALID,
    SEL_COUNTER,
    SEL_CNT_CLEAR,
    SEL_COMMIT,
    SEL_READBACK,
    SEL_STAGE_SLOT,
    SEL_STAGE_POLICY
  } reg_sel_e;

  // Register images
  function automatic logic [31:0] slot_image(stage_slot_t slot);
    return {6'd0, slot.pop, slot.push, 3'd0, slot.index, 1'b0, slot.len, slot.base};
  endfunction

  function automatic logic [31:0] policy_image(policy_t policy);
    return {
      1'b0,
      policy.tunnel,
      policy.ph_ipv6,
      policy.ph_slot,
      1'b0,
      policy.udp_len,
      policy.udp_csum,
      policy.udp_slot,
      1'b0,
      policy.ip4b_len,
      policy.ip4b_csum,
      policy.ip4b_slot,
      1'b0,
      policy.ip4a_len,
      policy.ip4a_csum,
      policy.ip4a_slot
    };
  endfunction

  // Access decode
  logic        [  REG_INDEX_W-1:0]                reg_index;
  reg_sel_e                                       reg_sel;
  logic                                           read_only;
  logic        [       SLOT_W-1:0]                slot_sel;
  logic        [COUNTER_SEL_W-1:0]                counter_sel;
  logic                                           access;
  logic                                           busy;
  logic                                           first_write;
  logic                                           command;
  logic        [    MAX_LEN_W-1:0]                max_len_strobe;
  logic        [    MAX_LEN_W-1:0]                max_len_merged;
  logic                                           max_len_low;
  logic                                           decode_error;
  logic        [   APB_DATA_W-1:0]                read_data;

  // Response registers
  logic                                           setup;
  logic                                           command_wait;
  logic        [   APB_DATA_W-1:0]                prdata_r;
  logic        [   APB_DATA_W-1:0]                prdata_nxt;
  logic                                           pready_r;
  logic                                           pready_nxt;
  logic                                           pslverr_r;
  logic                                           pslverr_nxt;

  // Requests of this access
  logic                                           ctrl_write;
  logic                                           max_len_write;
  logic        [     ERR_BITS-1:0]                err_clear;
  logic                                           swap;
  logic        [ NUM_COUNTERS-1:0]                count_clear;
  logic                                           commit_start;
  logic                                           readback_start;
  logic                                           slot_write;
  logic                                           policy_write;
  logic                                           readback_load;
  logic                                           readback_valid;
  logic                                           table_write;
  logic        [ TABLE_ADDR_W-1:0]                shadow_addr;

  // Control registers
  logic                                           enable_r;
  logic                                           enable_nxt;
  logic        [    MAX_LEN_W-1:0]                max_len_r;
  logic        [    MAX_LEN_W-1:0]                max_len_nxt;
  logic                                           active_bank_r;
  logic                                           active_bank_nxt;
  logic        [    NUM_BANKS-1:0][NUM_PROGS-1:0] prog_valid_r;
  logic        [    NUM_BANKS-1:0][NUM_PROGS-1:0] prog_valid_nxt;
  logic        [     ERR_BITS-1:0]                err_status_r;
  logic        [     ERR_BITS-1:0]                err_status_nxt;
  logic        [     ERR_BITS-1:0]                err_set;
  logic        [ NUM_COUNTERS-1:0]                count_event;
  logic        [ NUM_COUNTERS-1:0][         31:0] count_r;
  logic        [ NUM_COUNTERS-1:0][         31:0] count_nxt;

  // Command sequencing
  logic                                           commit_write_r;
  logic                                           readback_read_r;
  logic                                           readback_load_r;
  logic                                           commit_ok_r;
  logic                                           commit_ok_nxt;
  logic        [   PROG_IDX_W-1:0]                command_prog_r;
  logic        [   PROG_IDX_W-1:0]                command_prog_nxt;

  // Staging buffer
  stage_slot_t [    NUM_SLOTS-1:0]                stage_slot_r;
  stage_slot_t [    NUM_SLOTS-1:0]                stage_slot_nxt;
  policy_t                                        stage_policy_r;
  policy_t                                        stage_policy_nxt;

  // Commit rule check
  logic        [    NUM_SLOTS-1:0]                used;
  logic        [    NUM_SLOTS-1:0]                extent_ok;
  logic        [    NUM_SLOTS-1:0]                even;
  logic        [    NUM_SLOTS-1:0]                ipv4_ok;
  logic        [    NUM_SLOTS-1:0]                udp_ok;
  logic        [    NUM_SLOTS-1:0]                ph_ipv4_ok;
  logic        [    NUM_SLOTS-1:0]                ph_ipv6_ok;
  logic        [    NUM_SLOTS-1:0]                from_udp;
  logic                                           ip4a_named;
  logic                                           ip4b_named;
  logic                                           udp_named;
  logic                                           rule_1;
  logic                                           rule_2;
  logic                                           rule_3;
  logic                                           rule_4;
  logic                                           rule_5;
  logic                                           rules_ok;

  // Decode the register
  assign reg_index = i_paddr[APB_ADDR_W-1:2];
  assign slot_sel = reg_index[SLOT_W-1:0];
  assign counter_sel = reg_index[COUNTER_SEL_W-1:0];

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
      OFFSET_SWAP[APB_ADDR_W-1:2]: reg_sel = SEL_SWAP;
      OFFSET_MAX_LEN[APB_ADDR_W-1:2]: reg_sel = SEL_MAX_LEN;
      OFFSET_ERR_STATUS[APB_ADDR_W-1:2]: reg_sel = SEL_ERR_STATUS;
      OFFSET_PROG_VALID[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_PROG_VALID;
        read_only = 1'b1;
      end
      OFFSET_PKT_IN[APB_ADDR_W-1:2],
      OFFSET_PKT_OUT[APB_ADDR_W-1:2],
      OFFSET_ERRORS[APB_ADDR_W-1:2],
      OFFSET_TRUNCS[APB_ADDR_W-1:2],
      OFFSET_DROPS[APB_ADDR_W-1:2]: begin
        reg_sel   = SEL_COUNTER;
        read_only = 1'b1;
      end
      OFFSET_CNT_CLEAR[APB_ADDR_W-1:2]: reg_sel = SEL_CNT_CLEAR;
      OFFSET_COMMIT[APB_ADDR_W-1:2]: reg_sel = SEL_COMMIT;
      OFFSET_READBACK[APB_ADDR_W-1:2]: reg_sel = SEL_READBACK;
      OFFSET_STAGE_POLICY[APB_ADDR_W-1:2]: reg_sel = SEL_STAGE_POLICY;
      default: begin
        if (reg_index[REG_INDEX_W-1:SLOT_W] == OFFSET_STAGE_SLOT[APB_ADDR_W-1:SLOT_W+2]) begin
          reg_sel = SEL_STAGE_SLOT;
        end
      end
    endcase
  end

  // Qualify the access
  assign busy = commit_write_r | readback_read_r | readback_load_r;
  assign access = i_psel & i_penable;
  assign first_write = access & i_pwrite & ~busy;
  assign command = first_write & i_pstrb[0];

  // Merge MAX_LEN under the strobes and reject a value below the floor
  assign max_len_strobe = {{(MAX_LEN_W - 8) {i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign max_len_merged = (max_len_r & ~max_len_strobe) | (i_pwdata[MAX_LEN_W-1:0] & max_len_strobe);
  assign max_len_low = max_len_merged < MAX_LEN_W'(MAX_LEN_MIN);

  assign decode_error = (reg_sel == SEL_NONE) | (i_pwrite & read_only)
                      | (i_pwrite & (reg_sel == SEL_MAX_LEN) & max_len_low);

  // Requests
  assign ctrl_write = first_write & (reg_sel == SEL_CTRL);
  assign max_len_write = first_write & (reg_sel == SEL_MAX_LEN) & ~max_len_low;
  assign err_clear = (first_write & (reg_sel == SEL_ERR_STATUS) & i_pstrb[0])
                   ? i_pwdata[ERR_BITS-1:0] : '0;
  assign swap = command & (reg_sel == SEL_SWAP) & i_pwdata[0];
  assign count_clear = (command & (reg_sel == SEL_CNT_CLEAR)) ? i_pwdata[NUM_COUNTERS-1:0] : '0;
  assign commit_start = command & (reg_sel == SEL_COMMIT);
  assign readback_start = command & (reg_sel == SEL_READBACK);
  assign slot_write = first_write & (reg_sel == SEL_STAGE_SLOT);
  assign policy_write = first_write & (reg_sel == SEL_STAGE_POLICY);

  // Read data
  always_comb begin
    read_data = '0;
    unique case (reg_sel)
      SEL_ID: read_data = ID_VALUE;
      SEL_CTRL: read_data = {31'd0, enable_r};
      SEL_STATUS: read_data = {30'd0, i_idle, active_bank_r};
      SEL_MAX_LEN: read_data = {{(32 - MAX_LEN_W) {1'b0}}, max_len_r};
      SEL_ERR_STATUS: read_data = {{(32 - ERR_BITS) {1'b0}}, err_status_r};
      SEL_PROG_VALID: read_data = prog_valid_r;
      SEL_COUNTER: read_data = count_r[counter_sel];
      SEL_STAGE_SLOT: read_data = slot_image(stage_slot_r[slot_sel]);
      SEL_STAGE_POLICY: read_data = policy_image(stage_policy_r);
      default: read_data = '0;
    endcase
  end

  // Load the response in the setup phase and at the end of each wait
  assign setup = i_psel & ~i_penable;
  assign command_wait = i_pwrite & i_pstrb[0]
                      & ((reg_sel == SEL_COMMIT) | (reg_sel == SEL_READBACK));
  assign readback_valid = prog_valid_r[~active_bank_r][command_prog_r];

  always_comb begin
    prdata_nxt  = prdata_r;
    pready_nxt  = ~readback_start;
    pslverr_nxt = pslverr_r;
    if (setup) begin
      prdata_nxt  = read_data;
      pready_nxt  = ~command_wait;
      pslverr_nxt = decode_error;
    end else if (commit_start) begin
      pslverr_nxt = ~rules_ok;
    end else if (readback_read_r) begin
      pslverr_nxt = ~readback_valid;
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

  // Respond from the registers. The reset gating of the handshake is the one
  // path from an input to an APB output.
  assign o_prdata = prdata_r;
  assign o_pready = pready_r & i_rst_n;
  assign o_pslverr = pslverr_r;

  // Sequence COMMIT and READBACK
  assign commit_ok_nxt = commit_start ? rules_ok : commit_ok_r;
  assign command_prog_nxt = (commit_start | readback_start)
                          ? i_pwdata[PROG_IDX_W-1:0] : command_prog_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_write_r  <= 1'b0;
      readback_read_r <= 1'b0;
      readback_load_r <= 1'b0;
    end else begin
      commit_write_r  <= commit_start;
      readback_read_r <= readback_start;
      readback_load_r <= readback_read_r;
    end
  end

  // Hold the check result and program number, both loaded before any use
  always_ff @(posedge i_clk) begin
    commit_ok_r <= commit_ok_nxt;
    command_prog_r <= command_prog_nxt;
  end

  // Drive the table ports
  assign shadow_addr = {~active_bank_r, command_prog_r};
  assign table_write = commit_write_r & commit_ok_r;
  assign readback_load = readback_load_r & readback_valid;

  assign o_rb_hold = readback_read_r;
  assign o_rb_en = readback_read_r;
  assign o_rb_addr = shadow_addr;

  // Keep the array write out of a reset cycle, because reset preserves the entries
  assign o_wr_en = table_write & i_rst_n;
  assign o_wr_addr = shadow_addr;

  always_comb begin
    o_wr_prog.policy = stage_policy_r;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      o_wr_prog.slots[s].len_m1 = 6'(stage_slot_r[s].len - 1'b1);
      o_wr_prog.slots[s].base = stage_slot_r[s].base;
      o_wr_prog.slots[s].pop = stage_slot_r[s].pop;
      o_wr_prog.slots[s].push = stage_slot_r[s].push;
      o_wr_prog.slots[s].index = stage_slot_r[s].index;
    end
  end

  // Update the staging buffer
  always_comb begin
    stage_slot_nxt   = stage_slot_r;
    stage_policy_nxt = stage_policy_r;

    if (slot_write && i_pstrb[0]) begin
      stage_slot_nxt[slot_sel].base = i_pwdata[7:0];
    end
    if (slot_write && i_pstrb[1]) begin
      stage_slot_nxt[slot_sel].len = i_pwdata[14:8];
    end
    if (slot_write && i_pstrb[2]) begin
      stage_slot_nxt[slot_sel].index = i_pwdata[20:16];
    end
    if (slot_write && i_pstrb[3]) begin
      stage_slot_nxt[slot_sel].push = i_pwdata[24];
      stage_slot_nxt[slot_sel].pop  = i_pwdata[25];
    end

    if (policy_write && i_pstrb[0]) begin
      stage_policy_nxt.ip4a_slot = i_pwdata[4:0];
      stage_policy_nxt.ip4a_csum = i_pwdata[5];
      stage_policy_nxt.ip4a_len  = i_pwdata[6];
    end
    if (policy_write && i_pstrb[1]) begin
      stage_policy_nxt.ip4b_slot = i_pwdata[12:8];
      stage_policy_nxt.ip4b_csum = i_pwdata[13];
      stage_policy_nxt.ip4b_len  = i_pwdata[14];
    end
    if (policy_write && i_pstrb[2]) begin
      stage_policy_nxt.udp_slot = i_pwdata[20:16];
      stage_policy_nxt.udp_csum = i_pwdata[21];
      stage_policy_nxt.udp_len  = i_pwdata[22];
    end
    if (policy_write && i_pstrb[3]) begin
      stage_policy_nxt.ph_slot = i_pwdata[28:24];
      stage_policy_nxt.ph_ipv6 = i_pwdata[29];
      stage_policy_nxt.tunnel  = i_pwdata[30];
    end

    if (readback_load) begin
      stage_policy_nxt = i_rb_prog.policy;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        stage_slot_nxt[s].len   = {1'b0, i_rb_prog.slots[s].len_m1} + 1'b1;
        stage_slot_nxt[s].base  = i_rb_prog.slots[s].base;
        stage_slot_nxt[s].pop   = i_rb_prog.slots[s].pop;
        stage_slot_nxt[s].push  = i_rb_prog.slots[s].push;
        stage_slot_nxt[s].index = i_rb_prog.slots[s].index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_slot_r   <= '0;
      stage_policy_r <= '0;
    end else begin
      stage_slot_r   <= stage_slot_nxt;
      stage_policy_r <= stage_policy_nxt;
    end
  end

  // Check every slot in parallel
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    logic [STAGE_LEN_W-1:0] len;
    logic [PHV_ADDR_W-1:0]  base;
    logic [PHV_ADDR_W:0]    extent;

    assign len = stage_slot_r[s].len;
    assign base = stage_slot_r[s].base;
    assign extent = {1'b0, base} + {2'b0, len};

    assign used[s] = ~(stage_slot_r[s].push & stage_slot_r[s].pop);
    assign extent_ok[s] = (len != '0) & (len <= STAGE_LEN_W'(MAX_SLOT_LEN))
                        & (extent <= (PHV_ADDR_W + 1)'(PHV_BYTES));
    assign even[s] = ~base[0] & ~len[0];
    assign ipv4_ok[s] = ~base[0] & (len[1:0] == 2'd0) & (len >= IP4_LEN_MIN) & (len <= IP4_LEN_MAX);
    assign udp_ok[s] = len >= UDP_LEN_MIN;
    assign ph_ipv4_ok[s] = ~base[0] & (len >= PH_IPV4_LEN_MIN);
    assign ph_ipv6_ok[s] = ~base[0] & (len >= PH_IPV6_LEN_MIN);
  end

  // Combine the rules
  assign from_udp = {NUM_SLOTS{1'b1}} << stage_policy_r.udp_slot;
  assign ip4a_named = stage_policy_r.ip4a_csum | stage_policy_r.ip4a_len;
  assign ip4b_named = stage_policy_r.ip4b_csum | stage_policy_r.ip4b_len;
  assign udp_named = stage_policy_r.udp_csum | stage_policy_r.udp_len;

  assign rule_1 = &(~used | extent_ok);

  assign rule_2 = (~ip4a_named | (used[stage_policy_r.ip4a_slot] & ipv4_ok[stage_policy_r.ip4a_slot]))
                & (~ip4b_named | (used[stage_policy_r.ip4b_slot] & ipv4_ok[stage_policy_r.ip4b_slot]));

  assign rule_3 = ~udp_named
                | (used[stage_policy_r.udp_slot] & udp_ok[stage_policy_r.udp_slot]
                   & &(~(used & from_udp) | even));

  assign rule_4 = ~stage_policy_r.udp_csum
                | (used[stage_policy_r.ph_slot]
                   & (stage_policy_r.ph_ipv6 ? ph_ipv6_ok[stage_policy_r.ph_slot]
                                             : ph_ipv4_ok[stage_policy_r.ph_slot]));

  assign rule_5 = ~(ip4a_named & ip4b_named & (stage_policy_r.ip4a_slot == stage_policy_r.ip4b_slot))
                & ~(udp_named & ip4a_named & (stage_policy_r.ip4a_slot == stage_policy_r.udp_slot))
                & ~(udp_named & ip4b_named & (stage_policy_r.ip4b_slot == stage_policy_r.udp_slot));

  assign rules_ok = rule_1 & rule_2 & rule_3 & rule_4 & rule_5;

  // Update the settings
  assign enable_nxt = ctrl_write ? (i_pstrb[0] ? i_pwdata[0] : enable_r) : enable_r;
  assign max_len_nxt = max_len_write ? max_len_merged : max_len_r;
  assign active_bank_nxt = active_bank_r ^ swap;

  always_comb begin
    prog_valid_nxt = prog_valid_r;
    if (table_write) begin
      prog_valid_nxt[~active_bank_r][command_prog_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      max_len_r <= MAX_LEN_W'(MAX_LEN_RESET);
      active_bank_r <= 1'b0;
      prog_valid_r <= '0;
    end else begin
      enable_r <= enable_nxt;
      max_len_r <= max_len_nxt;
      active_bank_r <= active_bank_nxt;
      prog_valid_r <= prog_valid_nxt;
    end
  end

  assign o_enable = enable_r;
  assign o_max_len = max_len_r;
  assign o_active_bank = active_bank_r;
  assign o_prog_valid = prog_valid_r;

  // Set error causes, a set beats a clear in the same cycle
  assign err_set = i_frame_event.err;
  assign err_status_nxt = (err_status_r & ~err_clear) | err_set;

  // Count events, a clear in the same cycle keeps the new event
  assign count_event[CNT_PKT_IN] = i_pkt_in;
  assign count_event[CNT_PKT_OUT] = i_frame_event.pkt_out;
  assign count_event[CNT_ERRORS] = i_frame_event.err_pkt;
  assign count_event[CNT_TRUNCS] = i_frame_event.trunc;
  assign count_event[CNT_DROPS] = i_frame_event.drop;

  always_comb begin
    for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
      if (count_clear[c]) begin
        count_nxt[c] = {31'd0, count_event[c]};
      end else begin
        count_nxt[c] = count_r[c] + {31'd0, count_event[c]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      count_r <= '0;
    end else begin
      err_status_r <= err_status_nxt;
      count_r <= count_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+4:0] request;
  logic [2:0] command_state;

  assign request = {i_paddr, i_pwrite, i_pwdata, i_pstrb};
  assign command_state = {commit_write_r, readback_read_r, readback_load_r};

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

  property p_readback_sequence;
    @(posedge i_clk) disable iff (!i_rst_n)
      readback_read_r |=> readback_load_r && !readback_read_r && !commit_write_r;
  endproperty

  property p_one_command;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(command_state);
  endproperty
  // verilog_format: on

  property p_write_completes_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> access && o_pready && !o_pslverr;
  endproperty

  property p_write_to_shadow;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> o_wr_addr[TABLE_ADDR_W-1] != o_active_bank;
  endproperty

  property p_read_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rb_en |-> o_rb_hold && !o_pready;
  endproperty

  property p_max_len_floor;
    @(posedge i_clk) disable iff (!i_rst_n) o_max_len >= MAX_LEN_W'(MAX_LEN_MIN);
  endproperty

  property p_error_event_has_cause;
    @(posedge i_clk) disable iff (!i_rst_n) i_frame_event.err_pkt == (|i_frame_event.err);
  endproperty

  a_setup_then_access :
  assume property (p_setup_then_access);
  a_setup_holds_request :
  assume property (p_setup_holds_request);
  a_wait_holds_access :
  assume property (p_wait_holds_access);
  a_readback_sequence :
  assert property (p_readback_sequence);
  a_one_command :
  assert property (p_one_command);
  a_write_completes_access :
  assert property (p_write_completes_access);
  a_write_to_shadow :
  assert property (p_write_to_shadow);
  a_read_held :
  assert property (p_read_held);
  a_max_len_floor :
  assert property (p_max_len_floor);
  a_error_event_has_cause :
  assert property (p_error_event_has_cause);
`endif

endmodule
