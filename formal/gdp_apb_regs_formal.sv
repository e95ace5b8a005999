// Register file proof harness

module gdp_apb_regs_formal
  import gdp_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_psel,
    input logic                          i_penable,
    input logic                          i_pwrite,
    input logic         [APB_ADDR_W-1:0] i_paddr,
    input logic         [APB_DATA_W-1:0] i_pwdata,
    input logic         [           3:0] i_pstrb,
    input logic         [           2:0] i_pprot,
    input prog_t                         i_rb_prog,
    input logic                          i_pkt_in,
    input frame_event_t                  i_frame_event,
    input logic                          i_idle
);

  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;

  logic                     o_started;
  logic  [      SLOT_W-1:0] slot_r;

  logic                     o_pready;
  logic                     o_pslverr;
  logic                     o_active_bank;
  logic                     o_wr_en;
  logic  [TABLE_ADDR_W-1:0] o_wr_addr;
  prog_t                    o_wr_prog;

  logic  [             1:0] o_wait;
  logic                     o_bank;
  logic                     o_swap;
  logic                     o_commit_end;
  logic                     o_rules_ok;
  logic                     o_slot_ok;
  logic                     o_policy_ok;
  logic                     o_word_ok;
  logic                     access;

  // Run the register file under the APB master rules
  gdp_apb_port_formal u_port (
      .*,
      .o_enable (),
      .o_rb_hold(),
      .o_rb_en  (),
      .o_rb_addr()
  );

  gdp_apb_regs_track u_track (
      .*,
      .i_pready      (o_pready),
      .i_pslverr     (o_pslverr),
      .i_slot        (slot_r),
      .i_stage_slot  (u_port.u_dut.stage_slot_r[slot_r]),
      .i_stage_policy(u_port.u_dut.stage_policy_r),
      .i_wr_prog     (o_wr_prog)
  );

  // Follow one staged slot, the same in every cycle
  always_ff @(posedge i_clk) begin
    slot_r <= slot_r;
  end

  assign access = i_psel & i_penable;

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      a_ready_bound : assert (!(access && !o_pready && o_wait == 2'd2));
      a_bank_model : assert (o_active_bank == o_bank);
      a_write_shadow : assert (!o_wr_en || o_wr_addr[TABLE_ADDR_W-1] == !o_bank);
      a_write_commit :
      assert (!o_wr_en || (o_commit_end && o_pready && !o_pslverr
          && o_wr_addr[PROG_IDX_W-1:0] == i_pwdata[PROG_IDX_W-1:0]));
      a_write_rules : assert (!o_wr_en || o_rules_ok);
      a_write_word : assert (!o_wr_en || o_word_ok);
    end
  end

  // Induction lemmas on the staging buffer
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      a_staged_slot : assert (o_slot_ok);
      a_staged_policy : assert (o_policy_ok);
    end
  end

`ifdef GDP_FORMAL_WRITE
  localparam logic [APB_ADDR_W-3:0] REG_STAGE_SLOT = 10'h040;
  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;

  logic [SLOT_W:0] transfer_r;

  // Count the completed transfers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfer_r <= '0;
    end else if (access && o_pready && !transfer_r[SLOT_W]) begin
      transfer_r <= transfer_r + 1'b1;
    end
  end

  // Write the staged slots in order and then COMMIT. The solver picks the data, the strobes and
  // the idle cycles. A free order took longer than the time limit at the first reachable step.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_psel) begin
      m_slots_in_order :
      assume (transfer_r[SLOT_W]
          || (i_pwrite && i_paddr[APB_ADDR_W-1:2] == (REG_STAGE_SLOT | 10'(transfer_r[SLOT_W-1:0]))));
      m_commit_last :
      assume (!transfer_r[SLOT_W]
          || (i_pwrite && i_paddr[APB_ADDR_W-1:2] == REG_COMMIT && i_pstrb[0]));
    end
  end

  // Reach a passed COMMIT that writes the table
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      c_commit_written : cover (o_commit_end && o_pready && !o_pslverr && o_wr_en);
    end
  end
`else
  // Reach a refused COMMIT, a READBACK to its end and a second SWAP
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      c_commit_refused : cover (o_commit_end && o_pready && o_pslverr);
      c_readback_end :
      cover (access && i_paddr[APB_ADDR_W-1:2] == REG_READBACK && o_pready && o_wait == 2'd2);
      c_second_swap : cover (o_swap && o_bank);
    end
  end
`endif

endmodule
