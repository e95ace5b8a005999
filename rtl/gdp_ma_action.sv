// Match-action stage action unit

module gdp_ma_action
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Pipeline
    input logic                                 i_advance,
    // Cycles 0 to 4 are not read here, and the bank only in cycle 5
    /* verilator lint_off UNUSEDSIGNAL */
    input gdp_ma_pkg::slot_t [      LAST_CYC:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [ACTION_IDX_W-1:0] i_action,
    input logic              [      DATA_W-1:0] i_action_data,

    // Action table access
    input  logic                             i_act_commit,
    input  logic         [ACTION_ADDR_W-1:0] i_act_addr,
    input  action_word_t                     i_act_word,
    input  logic                             i_act_valid,
    input  logic                             i_act_read_req,
    output logic                             o_act_read_done,
    output action_word_t                     o_act_rd_word,
    output logic                             o_act_rd_valid,

    // PHV copies
    input logic     [PHV_W-1:0] i_sel_phv,
    input logic     [PHV_W-1:0] i_carry_phv,
    input ma_meta_t             i_carry_meta,

    // Stateful ALUs
    input  logic        [NUM_ARRAYS-1:0][HALF_W-1:0] i_salu_out,
    output salu_instr_t [NUM_ARRAYS-1:0]             o_instr,
    output logic                                     o_instr_apply,

    // Modified PHV
    output logic                 o_out_valid,
    output logic     [PHV_W-1:0] o_out_phv,
    output ma_meta_t             o_out_meta,

    // Events
    output logic o_ev_no_action
);

  localparam int unsigned CONT_CODES = 2 ** CONT_W;
  localparam int unsigned VALUE_BYTES = 4;
  localparam int unsigned VALUE_W = 8 * VALUE_BYTES;

  // Slot decode
  logic                                                    slot5_applies;
  logic                                                    slot6_applies;
  logic                                                    table_read;

  // Action table
  logic         [NUM_BANKS*NUM_ACTIONS-1:0]                word_valid_r;
  logic                                                    table_write;
  logic                                                    read_en;
  logic         [        ACTION_ADDR_W-1:0]                read_addr;
  logic                                                    read_valid;
  logic         [        ACTION_WORD_W-1:0]                read_data;
  action_word_t                                            ram_word;
  logic                                                    pipe_read_r;
  logic                                                    readback_valid_r;

  // Cycle 6
  logic                                                    instr_apply_r;
  logic                                                    hold_clk;
  action_word_t                                            hold_r;
  action_word_t                                            word;
  logic         [           CONT_CODES-1:0][  VALUE_W-1:0] container_value;
  logic         [              NUM_OPS-1:0][PHV_BYTES-1:0] byte_mask;
  logic         [              NUM_OPS-1:0][  VALUE_W-1:0] source_a;

  // Cycles 7 and 8
  logic                                                    stage_load;
  logic                                                    stage_clk;
  logic                                                    apply_r;
  alu_opcode_e  [              NUM_OPS-1:0]                opcode_r;
  logic         [              NUM_OPS-1:0][PHV_BYTES-1:0] byte_mask_r;
  logic         [              NUM_OPS-1:0][  VALUE_W-1:0] source_a_r;
  src_b_e       [              NUM_OPS-1:0]                src_b_r;
  logic         [              NUM_OPS-1:0][  VALUE_W-1:0] constant_r;
  logic         [               DATA_W-1:0]                data_r;
  logic         [        NUM_INSTANCES-1:0]                bitmap_set_r;
  logic         [        NUM_INSTANCES-1:0]                bitmap_clear_r;
  logic                                                    prog_en_r;
  logic         [           PROG_IDX_W-1:0]                prog_r;

  // Cycle 8
  logic         [              NUM_OPS-1:0][  VALUE_W-1:0] source_b;
  logic         [              NUM_OPS-1:0][  VALUE_W-1:0] result;

  // Decode the slots that use the table
  assign slot5_applies = i_slot[CYC_ACTION_READ].valid &&
      (i_slot[CYC_ACTION_READ].kind == SLOT_PHV) && i_slot[CYC_ACTION_READ].apply;
  assign slot6_applies = i_slot[CYC_ARRAY_READ].valid &&
      (i_slot[CYC_ARRAY_READ].kind == SLOT_PHV) && i_slot[CYC_ARRAY_READ].apply;
  assign table_read = i_advance && slot5_applies;

  // Take a READBACK in a cycle without a table read
  assign o_act_read_done = i_act_read_req && !table_read;

  // Share the read port between the pipeline and READBACK
  assign read_en = table_read || o_act_read_done;
  assign read_addr = table_read ? {i_slot[CYC_ACTION_READ].bank, i_action} : i_act_addr;
  assign read_valid = word_valid_r[read_addr];

  // Hold writes off during reset, which keeps the words, because the commit pulse comes from a
  // register that is still unknown in its first cycle
  assign table_write = i_act_commit && i_rst_n;

  gdp_rf_1r1w #(
      .DEPTH(ACTION_TABLE_DEPTH),
      .WIDTH(ACTION_WORD_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_ren  (read_en),
      .i_raddr(read_addr),
      .o_rdata(read_data),
      .i_wen  (table_write),
      .i_waddr(i_act_addr),
      .i_wdata(i_act_word)
  );

  assign ram_word = read_data;

  // Write the valid bits at COMMIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
    end else if (i_act_commit) begin
      word_valid_r[i_act_addr] <= i_act_valid;
    end
  end

  // Track the reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_read_r      <= 1'b0;
      readback_valid_r <= 1'b0;
      instr_apply_r    <= 1'b0;
    end else begin
      pipe_read_r <= table_read;
      if (o_act_read_done) begin
        readback_valid_r <= read_valid;
      end
      if (i_advance) begin
        instr_apply_r <= table_read && read_valid;
      end
    end
  end

  assign o_act_rd_word  = ram_word;
  assign o_act_rd_valid = readback_valid_r;

  // Hold the word for a slot that stalls in cycle 6
  gdp_clock_gate u_hold_gate (
      .i_clk        (i_clk),
      .i_enable     (pipe_read_r),
      .i_test_enable(i_test_enable),
      .o_gclk       (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_r <= ram_word;
  end

  assign word = pipe_read_r ? ram_word : hold_r;

  // Drive the stateful instructions
  assign o_instr = word.salu;
  assign o_instr_apply = instr_apply_r;

  // Count a PHV whose word is not valid once, as it leaves cycle 6
  assign o_ev_no_action = i_advance && slot6_applies && !instr_apply_r;

  // Lay out the containers for source A
  for (genvar container = 0; container < CONT_CODES; container++) begin : g_container
    if (container < NUM_CONTAINERS) begin : g_phv
      localparam int unsigned BYTES = container_bytes(container);
      localparam int unsigned FIRST = container_first_byte(container);

      for (genvar position = 0; position < VALUE_BYTES; position++) begin : g_byte
        if (position < BYTES) begin : g_used
          assign container_value[container][8*position+:8] =
              i_sel_phv[8*(FIRST+BYTES-1-position)+:8];
        end else begin : g_zero
          assign container_value[container][8*position+:8] = '0;
        end
      end
    end else begin : g_none
      assign container_value[container] = '0;
    end
  end

  // Select source A and decode the destination bytes
  for (genvar op = 0; op < NUM_OPS; op++) begin : g_op_select
    logic writes;

    assign source_a[op] = container_value[word.ops[op].src_a];
    assign writes = (word.ops[op].op <= OP_XOR);

    for (genvar byte_index = 0; byte_index < PHV_BYTES; byte_index++) begin : g_byte
      localparam int unsigned CONTAINER = byte_container(byte_index);
      localparam int unsigned SIGNIFICANCE = byte_significance(byte_index);

      assign byte_mask[op][byte_index] = writes &&
          (word.ops[op].dest == CONT_W'(CONTAINER)) && word.ops[op].byte_en[SIGNIFICANCE];
    end
  end

  // Register the operations as the slot leaves cycle 6
  assign stage_load = i_advance && instr_apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= 1'b0;
    end else if (i_advance && i_slot[CYC_ARRAY_READ].valid) begin
      apply_r <= instr_apply_r;
    end
  end

  gdp_clock_gate u_stage_gate (
      .i_clk        (i_clk),
      .i_enable     (stage_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    for (int op = 0; op < NUM_OPS; op++) begin
      opcode_r[op]   <= word.ops[op].op;
      src_b_r[op]    <= word.ops[op].src_b;
      constant_r[op] <= word.ops[op].constant;
    end
    byte_mask_r    <= byte_mask;
    source_a_r     <= source_a;
    data_r         <= i_action_data;
    bitmap_set_r   <= word.bitmap_set;
    bitmap_clear_r <= word.bitmap_clear;
    prog_en_r      <= word.prog_en;
    prog_r         <= word.prog;
  end

  // Compute the four results
  always_comb begin
    for (int op = 0; op < NUM_OPS; op++) begin
      logic               subtract;
      logic [VALUE_W-1:0] addend;
      // Bit 0 only carries the subtract's +1 into the sum
      /* verilator lint_off UNUSEDSIGNAL */
      logic [  VALUE_W:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */

      unique case (src_b_r[op])
        SRC_B_CONST: source_b[op] = constant_r[op];
        SRC_B_DATA:  source_b[op] = data_r;
        SRC_B_SALU0: source_b[op] = i_salu_out[0];
        SRC_B_SALU1: source_b[op] = i_salu_out[1];
        default:     source_b[op] = constant_r[op];
      endcase

      // Share one adder between ADD and SUB
      subtract = (opcode_r[op] == OP_SUB);
      addend   = subtract ? ~source_b[op] : source_b[op];
      sum      = {source_a_r[op], 1'b1} + {addend, subtract};

      unique case (opcode_r[op])
        OP_SET:  result[op] = source_b[op];
        OP_ADD:  result[op] = sum[VALUE_W:1];
        OP_SUB:  result[op] = sum[VALUE_W:1];
        OP_AND:  result[op] = source_a_r[op] & source_b[op];
        OP_OR:   result[op] = source_a_r[op] | source_b[op];
        OP_XOR:  result[op] = source_a_r[op] ^ source_b[op];
        default: result[op] = source_b[op];
      endcase
    end
  end

  // Merge the results into the PHV, the highest operation winning
  for (genvar byte_index = 0; byte_index < PHV_BYTES; byte_index++) begin : g_merge
    localparam int unsigned SIGNIFICANCE = byte_significance(byte_index);

    always_comb begin
      o_out_phv[8*byte_index+:8] = i_carry_phv[8*byte_index+:8];
      for (int op = 0; op < NUM_OPS; op++) begin
        if (apply_r && byte_mask_r[op][byte_index]) begin
          o_out_phv[8*byte_index+:8] = result[op][8*SIGNIFICANCE+:8];
        end
      end
    end
  end

  // Apply the metadata operations
  always_comb begin
    o_out_meta = i_carry_meta;
    if (apply_r) begin
      o_out_meta.bitmap = (i_carry_meta.bitmap & ~bitmap_clear_r) | bitmap_set_r;
      if (prog_en_r) begin
        o_out_meta.prog = prog_r;
      end
    end
  end

  assign o_out_valid = i_slot[CYC_WRITE_BACK].valid && (i_slot[CYC_WRITE_BACK].kind == SLOT_PHV);

  // Assertions
`ifndef SYNTHESIS
  property p_no_read_write_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(read_en && table_write && (read_addr == i_act_addr));
  endproperty

  property p_done_with_request;
    @(posedge i_clk) disable iff (!i_rst_n) o_act_read_done |-> i_act_read_req;
  endproperty

  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_act_read_req && !o_act_read_done |=> i_act_read_req && $stable(
        i_act_addr
    );
  endproperty

  property p_request_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) o_act_read_done |=> !i_act_read_req;
  endproperty

  property p_commit_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) i_act_commit |=> !i_act_commit;
  endproperty

  property p_commit_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_act_commit && i_act_read_req);
  endproperty

  property p_readback_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_act_read_done |=> !$isunknown(
        {o_act_rd_word, o_act_rd_valid}
    );
  endproperty

  property p_slot_gap;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_slot[CYC_ARRAY_READ].valid |-> !i_slot[CYC_ACTION_READ].valid && !i_slot[CYC_UPDATE].valid;
  endproperty

  property p_apply_has_slot;
    @(posedge i_clk) disable iff (!i_rst_n) o_instr_apply |-> slot6_applies;
  endproperty

  property p_instr_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_instr_apply |-> !$isunknown(
        o_instr
    );
  endproperty

  property p_out_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> !$isunknown(
        {o_out_phv, o_out_meta}
    );
  endproperty

  property p_apply_only_phv;
    @(posedge i_clk) disable iff (!i_rst_n)
      apply_r && i_slot[CYC_WRITE_BACK].valid |-> i_slot[CYC_WRITE_BACK].kind == SLOT_PHV;
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_no_read_write_collision :
  assert property (p_no_read_write_collision);
  a_done_with_request :
  assert property (p_done_with_request);
  a_request_held :
  assert property (p_request_held);
  a_request_dropped :
  assert property (p_request_dropped);
  a_commit_pulse :
  assert property (p_commit_pulse);
  a_commit_alone :
  assert property (p_commit_alone);
  a_readback_known :
  assert property (p_readback_known);
  a_slot_gap :
  assert property (p_slot_gap);
  a_apply_has_slot :
  assert property (p_apply_has_slot);
  a_instr_known :
  assert property (p_instr_known);
  a_out_known :
  assert property (p_out_known);
  a_apply_only_phv :
  assert property (p_apply_only_phv);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
