// Match-action stateful ALUs

module gdp_ma_salu
  import gdp_pkg::PHV_W;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Slot positions
    input logic               i_advance,
    input slot_t [LAST_CYC:0] i_slot,

    // Index, operand and instruction sources
    input logic        [NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] i_reg_hash,
    input logic        [    DATA_W-1:0]                  i_action_data,
    input salu_instr_t [NUM_ARRAYS-1:0]                  i_instr,
    input logic                                          i_instr_apply,
    input logic        [     PHV_W-1:0]                  i_sel_phv,

    // Register access
    input  ra_req_t              i_ra_req,
    output logic                 o_ra_done,
    output logic    [WORD_W-1:0] o_ra_rdata,

    // Clear sweep
    input  logic i_clear,
    output logic o_clearing,

    // Stateful outputs
    output logic [NUM_ARRAYS-1:0][HALF_W-1:0] o_salu_out
);

  localparam int unsigned GROUP_SIZE = CONT_BASE_16;
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);

  // Slot decode
  logic                                    valid_4;
  logic                                    phv_6;
  logic                                    reg_6;
  logic                                    valid_7;
  logic                                    phv_7;
  logic                                    reg_read_7;
  logic                                    reg_write_7;

  // Clear sweep
  logic                                    clearing_r;
  logic                                    clearing_nxt;
  logic [ARRAY_IDX_W-1:0]                  clear_index_r;
  logic [ARRAY_IDX_W-1:0]                  clear_index_nxt;

  // Operand containers
  logic [ GROUP_SIZE-1:0][            7:0] cont_8;
  logic [ GROUP_SIZE-1:0][           15:0] cont_16;
  logic [ GROUP_SIZE-1:0][           31:0] cont_32;

  // Array read and write ports
  logic [ NUM_ARRAYS-1:0]                  active_6;
  logic [ NUM_ARRAYS-1:0]                  forward_6;
  logic [ NUM_ARRAYS-1:0]                  stage_load;
  logic [ NUM_ARRAYS-1:0]                  ren;
  logic [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] raddr;
  logic [ NUM_ARRAYS-1:0]                  write_back;
  logic [ NUM_ARRAYS-1:0]                  wen;
  logic [ NUM_ARRAYS-1:0][ARRAY_IDX_W-1:0] waddr;

  // Cycle 7 and result state
  logic [ NUM_ARRAYS-1:0]                  active_7_r;
  logic [ NUM_ARRAYS-1:0]                  result_active_r;
  logic [ NUM_ARRAYS-1:0][     WORD_W-1:0] old_word;

  // Register access answer
  logic                                    ra_done_nxt;
  logic                                    ra_rdata_load;
  logic                                    ra_rdata_clk;

  // Decode the slots this unit works on
  assign valid_4 = i_slot[CYC_COMPARE].valid;
  assign phv_6 = i_slot[CYC_ARRAY_READ].valid && (i_slot[CYC_ARRAY_READ].kind == SLOT_PHV);
  assign reg_6 = i_slot[CYC_ARRAY_READ].valid &&
      ((i_slot[CYC_ARRAY_READ].kind == SLOT_REG_READ) ||
       (i_slot[CYC_ARRAY_READ].kind == SLOT_REG_WRITE));
  assign valid_7 = i_slot[CYC_UPDATE].valid;
  assign phv_7 = valid_7 && (i_slot[CYC_UPDATE].kind == SLOT_PHV);
  assign reg_read_7 = valid_7 && (i_slot[CYC_UPDATE].kind == SLOT_REG_READ);
  assign reg_write_7 = valid_7 && (i_slot[CYC_UPDATE].kind == SLOT_REG_WRITE);

  // Step the clear sweep
  always_comb begin
    clearing_nxt    = clearing_r;
    clear_index_nxt = clear_index_r;
    if (clearing_r) begin
      clear_index_nxt = clear_index_r + 1'b1;
      if (clear_index_r == ARRAY_IDX_W'(ARRAY_DEPTH - 1)) begin
        clearing_nxt = 1'b0;
      end
    end else if (i_clear) begin
      clearing_nxt    = 1'b1;
      clear_index_nxt = '0;
    end
  end

  // Start a sweep out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r    <= 1'b1;
      clear_index_r <= '0;
    end else begin
      clearing_r    <= clearing_nxt;
      clear_index_r <= clear_index_nxt;
    end
  end

  // Report the sweep from the CLEAR pulse on, to hold off admission in that cycle
  assign o_clearing = clearing_r || i_clear;

  // Slice the containers out of the PHV, first byte most significant
  for (genvar member = 0; member < GROUP_SIZE; member++) begin : g_cont
    localparam int unsigned FIRST_8 = container_first_byte(member);
    localparam int unsigned FIRST_16 = container_first_byte(CONT_BASE_16 + member);
    localparam int unsigned FIRST_32 = container_first_byte(CONT_BASE_32 + member);

    assign cont_8[member] = i_sel_phv[8*FIRST_8+:8];
    assign cont_16[member] = {i_sel_phv[8*FIRST_16+:8], i_sel_phv[8*(FIRST_16+1)+:8]};
    assign cont_32[member] = {
      i_sel_phv[8*FIRST_32+:8],
      i_sel_phv[8*(FIRST_32+1)+:8],
      i_sel_phv[8*(FIRST_32+2)+:8],
      i_sel_phv[8*(FIRST_32+3)+:8]
    };
  end

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array
    // Hash for cycles 5 and 6
    logic        [ARRAY_IDX_W-1:0] hash_r;

    // Cycle 6 index and operand
    salu_instr_t                   instr;
    logic        [   MEMBER_W-1:0] member;
    logic        [     HALF_W-1:0] cont_value;
    logic        [     HALF_W-1:0] operand;
    logic        [ARRAY_IDX_W-1:0] data_index;
    logic                          match_hash;
    logic                          match_data;
    logic                          match_reg;
    logic                          match_result;

    // Cycle 7 staging
    logic                          stage_clk;
    cond_e                         cond_r;
    out_sel_e                      out_sel_r;
    update_e                       lo_true_r;
    update_e                       lo_false_r;
    update_e                       hi_true_r;
    update_e                       hi_false_r;
    logic        [     HALF_W-1:0] operand_r;
    logic        [ARRAY_IDX_W-1:0] index_r;
    logic                          forward_r;
    logic                          read_r;

    // Array data
    logic        [     WORD_W-1:0] wdata;
    logic        [     WORD_W-1:0] rdata;
    logic                          hold_clk;
    logic        [     WORD_W-1:0] hold_r;

    // Update
    logic        [     HALF_W-1:0] old_lo;
    logic        [     HALF_W-1:0] old_hi;
    logic                          lo_less;
    logic                          hi_less;
    logic                          cond_holds;
    update_e                       lo_kind;
    update_e                       hi_kind;
    logic        [       HALF_W:0] lo_sum;
    logic        [     HALF_W-1:0] hi_sum;
    logic        [     HALF_W-1:0] lo_inc;
    logic        [     HALF_W-1:0] hi_inc;
    logic                          carry;
    logic        [     HALF_W-1:0] new_lo;
    logic        [     HALF_W-1:0] new_hi;
    logic        [     WORD_W-1:0] new_word;
    logic        [     HALF_W-1:0] out_value;
    logic        [     HALF_W-1:0] salu_out_nxt;

    // Result register
    logic                          result_load;
    logic                          result_clk;
    logic        [     WORD_W-1:0] result_word_r;
    logic        [ARRAY_IDX_W-1:0] result_index_r;

    // Capture the hash as the slot moves 4 to 5
    always_ff @(posedge i_clk) begin
      if (i_advance && valid_4) begin
        hash_r <= i_reg_hash[array];
      end
    end

    // Decide whether the slot uses this array
    assign instr = i_instr[array];
    assign data_index = i_action_data[ARRAY_IDX_W-1:0];
    assign active_6[array] = (phv_6 && i_instr_apply && instr.enable) ||
        (reg_6 && (i_ra_req.array == 1'(array)));

    // Select the index
    always_comb begin
      if (reg_6) begin
        raddr[array] = i_ra_req.index;
      end else if (instr.index_src == INDEX_DATA) begin
        raddr[array] = data_index;
      end else begin
        raddr[array] = hash_r;
      end
    end

    // Compare every index source with the word in cycle 8 before the select, to keep the action
    // RAM output off the comparator.
    assign match_hash = (hash_r == result_index_r);
    assign match_data = (data_index == result_index_r);
    assign match_reg  = (i_ra_req.index == result_index_r);

    always_comb begin
      if (reg_6) begin
        match_result = match_reg;
      end else if (instr.index_src == INDEX_DATA) begin
        match_result = match_data;
      end else begin
        match_result = match_hash;
      end
    end

    // Skip the read that would collide with the write back and forward instead
    assign forward_6[array] = active_6[array] && result_active_r[array] && match_result;
    assign ren[array] = i_advance && active_6[array] && !forward_6[array];

    // Select the operand, where a container of 96 or more reads zero
    assign member = instr.opnd_cont[MEMBER_W-1:0];

    always_comb begin
      if (instr.opnd_cont < CONT_W'(CONT_BASE_16)) begin
        cont_value = HALF_W'(cont_8[member]);
      end else if (instr.opnd_cont < CONT_W'(CONT_BASE_32)) begin
        cont_value = HALF_W'(cont_16[member]);
      end else if (instr.opnd_cont < CONT_W'(NUM_CONTAINERS)) begin
        cont_value = cont_32[member];
      end else begin
        cont_value = '0;
      end
    end

    always_comb begin
      case (instr.opnd_src)
        OPND_CONT: operand = cont_value;
        OPND_DATA: operand = i_action_data;
        default:   operand = instr.constant;
      endcase
    end

    // Stage the instruction as the slot moves 6 to 7
    assign stage_load[array] = i_advance && active_6[array];

    gdp_clock_gate u_stage_gate (
        .i_clk        (i_clk),
        .i_enable     (stage_load[array]),
        .i_test_enable(i_test_enable),
        .o_gclk       (stage_clk)
    );

    always_ff @(posedge stage_clk) begin
      cond_r     <= instr.cond;
      out_sel_r  <= instr.out_sel;
      lo_true_r  <= instr.lo_true;
      lo_false_r <= instr.lo_false;
      hi_true_r  <= instr.hi_true;
      hi_false_r <= instr.hi_false;
      operand_r  <= operand;
      index_r    <= raddr[array];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_7_r[array] <= 1'b0;
        forward_r         <= 1'b0;
        read_r            <= 1'b0;
      end else begin
        if (i_advance) begin
          active_7_r[array] <= active_6[array];
          forward_r         <= forward_6[array];
        end
        read_r <= ren[array];
      end
    end

    // Give the write port to the sweep while it runs
    assign write_back[array] = i_advance && result_active_r[array];
    assign wen[array] = clearing_r || write_back[array];
    assign waddr[array] = clearing_r ? clear_index_r : result_index_r;
    assign wdata = clearing_r ? '0 : result_word_r;

    // Read and write the array
    gdp_rf_128x64 #(
        .DEPTH(ARRAY_DEPTH),
        .WIDTH(WORD_W)
    ) u_array (
        .i_clk  (i_clk),
        .i_ren  (ren[array]),
        .i_raddr(raddr[array]),
        .o_rdata(rdata),
        .i_wen  (wen[array]),
        .i_waddr(waddr[array]),
        .i_wdata(wdata)
    );

    // Hold the read data for a slot that stalls in cycle 7
    gdp_clock_gate u_hold_gate (
        .i_clk        (i_clk),
        .i_enable     (read_r),
        .i_test_enable(i_test_enable),
        .o_gclk       (hold_clk)
    );

    always_ff @(posedge hold_clk) begin
      hold_r <= rdata;
    end

    // Pick the old word
    always_comb begin
      if (forward_r) begin
        old_word[array] = result_word_r;
      end else if (read_r) begin
        old_word[array] = rdata;
      end else begin
        old_word[array] = hold_r;
      end
    end

    assign old_lo  = old_word[array][HALF_W-1:0];
    assign old_hi  = old_word[array][WORD_W-1:HALF_W];

    // Evaluate the condition
    assign lo_less = (old_lo < operand_r);
    assign hi_less = (old_hi < operand_r);

    always_comb begin
      case (cond_r)
        COND_ALWAYS: cond_holds = 1'b1;
        COND_EQ:     cond_holds = (old_lo == operand_r);
        COND_NE:     cond_holds = (old_lo != operand_r);
        COND_LT:     cond_holds = lo_less;
        COND_GE:     cond_holds = !lo_less;
        default:     cond_holds = 1'b0;
      endcase
    end

    assign lo_kind = cond_holds ? lo_true_r : lo_false_r;
    assign hi_kind = cond_holds ? hi_true_r : hi_false_r;

    // Form the candidate values of both halves
    assign lo_sum = {1'b0, old_lo} + {1'b0, operand_r};
    assign hi_sum = old_hi + operand_r;
    assign lo_inc = old_lo + 1'b1;
    assign hi_inc = old_hi + 1'b1;
    assign carry = ((lo_kind == UPD_ADD) && lo_sum[HALF_W]) || ((lo_kind == UPD_INC) && (&old_lo));

    // Update lo, where CARRY keeps the half
    always_comb begin
      case (lo_kind)
        UPD_SET:   new_lo = operand_r;
        UPD_ADD:   new_lo = lo_sum[HALF_W-1:0];
        UPD_SUB:   new_lo = old_lo - operand_r;
        UPD_INC:   new_lo = lo_inc;
        UPD_MAX:   new_lo = lo_less ? operand_r : old_lo;
        UPD_MIN:   new_lo = lo_less ? old_lo : operand_r;
        UPD_OR:    new_lo = old_lo | operand_r;
        UPD_CLEAR: new_lo = '0;
        default:   new_lo = old_lo;
      endcase
    end

    // Update hi
    always_comb begin
      case (hi_kind)
        UPD_SET:   new_hi = operand_r;
        UPD_ADD:   new_hi = hi_sum;
        UPD_SUB:   new_hi = old_hi - operand_r;
        UPD_INC:   new_hi = hi_inc;
        UPD_MAX:   new_hi = hi_less ? operand_r : old_hi;
        UPD_MIN:   new_hi = hi_less ? old_hi : operand_r;
        UPD_OR:    new_hi = old_hi | operand_r;
        UPD_CLEAR: new_hi = '0;
        UPD_CARRY: new_hi = carry ? hi_inc : old_hi;
        default:   new_hi = old_hi;
      endcase
    end

    // Select the output
    always_comb begin
      case (out_sel_r)
        OUT_OLD_LO: out_value = old_lo;
        OUT_OLD_HI: out_value = old_hi;
        OUT_NEW_LO: out_value = new_lo;
        OUT_NEW_HI: out_value = new_hi;
        OUT_COND:   out_value = HALF_W'(cond_holds);
        default:    out_value = '0;
      endcase
    end

    // Give zero for a register slot or a disabled instruction
    assign salu_out_nxt = (phv_7 && active_7_r[array]) ? out_value : '0;

    // Form the word to write back
    always_comb begin
      if (reg_write_7) begin
        new_word = i_ra_req.wdata;
      end else if (reg_read_7) begin
        new_word = old_word[array];
      end else begin
        new_word = {new_hi, new_lo};
      end
    end

    // Load the result as the slot moves 7 to 8
    assign result_load = i_advance && active_7_r[array];

    gdp_clock_gate u_result_gate (
        .i_clk        (i_clk),
        .i_enable     (result_load),
        .i_test_enable(i_test_enable),
        .o_gclk       (result_clk)
    );

    always_ff @(posedge result_clk) begin
      result_word_r  <= new_word;
      result_index_r <= index_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        result_active_r[array] <= 1'b0;
      end else if (i_advance) begin
        result_active_r[array] <= active_7_r[array];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance && valid_7) begin
        o_salu_out[array] <= salu_out_nxt;
      end
    end
  end

  // Answer the register access as its slot moves 7 to 8
  assign ra_done_nxt   = i_advance && (reg_read_7 || reg_write_7);
  assign ra_rdata_load = i_advance && reg_read_7;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ra_done <= 1'b0;
    end else begin
      o_ra_done <= ra_done_nxt;
    end
  end

  gdp_clock_gate u_ra_rdata_gate (
      .i_clk        (i_clk),
      .i_enable     (ra_rdata_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (ra_rdata_clk)
  );

  always_ff @(posedge ra_rdata_clk) begin
    o_ra_rdata <= old_word[i_ra_req.array];
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ARRAYS-1:0][1:0] in_flight_r;
  logic                       slot_6_to_8;
  logic                       reg_in_flight;

  assign slot_6_to_8 = i_slot[CYC_ARRAY_READ].valid || i_slot[CYC_UPDATE].valid ||
      i_slot[CYC_WRITE_BACK].valid;
  assign reg_in_flight = reg_6 || reg_read_7 || reg_write_7;

  // Count active slots between the read and the write back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int array = 0; array < NUM_ARRAYS; array++) begin
        in_flight_r[array] <= in_flight_r[array] + 2'(stage_load[array]) - 2'(write_back[array]);
      end
    end
  end

  property p_slots_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot[CYC_UPDATE].valid &&
        (i_slot[CYC_ARRAY_READ].valid || i_slot[CYC_WRITE_BACK].valid));
  endproperty

  property p_no_slot_while_clearing;
    @(posedge i_clk) disable iff (!i_rst_n) o_clearing |-> !slot_6_to_8;
  endproperty

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !clearing_r && !slot_6_to_8;
  endproperty

  property p_sweep_starts_at_zero;
    @(posedge i_clk) disable iff (!i_rst_n) !clearing_r && clearing_nxt |-> clear_index_nxt == '0;
  endproperty

  property p_sweep_ends_at_last_word;
    @(posedge i_clk) disable iff (!i_rst_n)
      clearing_r && !clearing_nxt |-> clear_index_r == ARRAY_IDX_W'(ARRAY_DEPTH - 1);
  endproperty

  property p_ra_done_register_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_ra_done |-> i_slot[CYC_WRITE_BACK].valid && (i_slot[CYC_WRITE_BACK].kind != SLOT_PHV);
  endproperty

  property p_ra_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_ra_done |=> !o_ra_done;
  endproperty

  property p_ra_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) reg_in_flight |-> $stable(
        i_ra_req
    );
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  for (genvar array = 0; array < NUM_ARRAYS; array++) begin : g_array_checks
    property p_no_collision;
      @(posedge i_clk) disable iff (!i_rst_n)
        !(ren[array] && wen[array] && (raddr[array] == waddr[array]));
    endproperty

    property p_sweep_writes_only;
      @(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> wen[array] && !ren[array];
    endproperty

    property p_forward_skips_read;
      @(posedge i_clk) disable iff (!i_rst_n) forward_6[array] |-> !ren[array];
    endproperty

    property p_one_write_back;
      @(posedge i_clk) disable iff (!i_rst_n) in_flight_r[array] <= 2'd1;
    endproperty

    property p_write_back_done;
      @(posedge i_clk) disable iff (!i_rst_n)
        !i_slot[CYC_UPDATE].valid && !i_slot[CYC_WRITE_BACK].valid |-> in_flight_r[array] == '0;
    endproperty

    property p_write_back_in_slot;
      @(posedge i_clk) disable iff (!i_rst_n)
        result_active_r[array] |-> i_slot[CYC_WRITE_BACK].valid;
    endproperty

    a_no_collision :
    assert property (p_no_collision);
    a_sweep_writes_only :
    assert property (p_sweep_writes_only);
    a_forward_skips_read :
    assert property (p_forward_skips_read);
    a_one_write_back :
    assert property (p_one_write_back);
    a_write_back_done :
    assert property (p_write_back_done);
    a_write_back_in_slot :
    assert property (p_write_back_in_slot);
  end

  a_slots_apart :
  assert property (p_slots_apart);
  a_no_slot_while_clearing :
  assert property (p_no_slot_while_clearing);
  a_clear_when_idle :
  assert property (p_clear_when_idle);
  a_sweep_starts_at_zero :
  assert property (p_sweep_starts_at_zero);
  a_sweep_ends_at_last_word :
  assert property (p_sweep_ends_at_last_word);
  a_ra_done_register_slot :
  assert property (p_ra_done_register_slot);
  a_ra_done_pulse :
  assert property (p_ra_done_pulse);
  a_ra_req_stable :
  assert property (p_ra_req_stable);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
