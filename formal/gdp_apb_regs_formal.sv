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

  logic                                    started;
  logic  [      SLOT_W-1:0]                slot_r;

  logic  [  APB_DATA_W-1:0]                prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    enable;
  logic  [   MAX_LEN_W-1:0]                max_len;
  logic                                    active_bank;
  logic  [   NUM_BANKS-1:0][NUM_PROGS-1:0] prog_valid;
  logic                                    rb_hold;
  logic                                    rb_en;
  logic  [TABLE_ADDR_W-1:0]                rb_addr;
  logic                                    wr_en;
  logic  [TABLE_ADDR_W-1:0]                wr_addr;
  prog_t                                   wr_prog;

  logic  [             1:0]                wait_count;
  logic                                    bank;
  logic                                    swap;
  logic                                    commit_end;
  logic                                    rules_ok;
  logic                                    slot_ok;
  logic                                    policy_ok;
  logic                                    word_ok;
  logic                                    access;

  gdp_apb_regs u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_enable     (enable),
      .o_max_len    (max_len),
      .o_active_bank(active_bank),
      .o_prog_valid (prog_valid),
      .o_rb_hold    (rb_hold),
      .o_rb_en      (rb_en),
      .o_rb_addr    (rb_addr),
      .i_rb_prog    (i_rb_prog),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_prog    (wr_prog),
      .i_pkt_in     (i_pkt_in),
      .i_frame_event(i_frame_event),
      .i_idle       (i_idle)
  );

  gdp_apb_regs_track u_track (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pready      (pready),
      .i_pslverr     (pslverr),
      .i_rb_prog     (i_rb_prog),
      .i_slot        (slot_r),
      .i_stage_slot  (u_dut.stage_slot_r[slot_r]),
      .i_stage_policy(u_dut.stage_policy_r),
      .i_wr_prog     (wr_prog),
      .o_wait        (wait_count),
      .o_bank        (bank),
      .o_swap        (swap),
      .o_commit_end  (commit_end),
      .o_rules_ok    (rules_ok),
      .o_slot_ok     (slot_ok),
      .o_policy_ok   (policy_ok),
      .o_word_ok     (word_ok)
  );

  // Hold the master to the APB rules and check the response lemmas
  gdp_apb_port_formal u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pready       (pready),
      .i_pready_r     (u_dut.pready_r),
      .i_commit_write (u_dut.commit_write_r),
      .i_readback_read(u_dut.readback_read_r),
      .i_readback_load(u_dut.readback_load_r),
      .o_started      (started)
  );

  // Follow one staged slot, the same in every cycle
  always_ff @(posedge i_clk) begin
    slot_r <= slot_r;
  end

  assign access = i_psel & i_penable;

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_ready_bound : assert (!(access && !pready && wait_count == 2'd2));
      a_bank_model : assert (active_bank == bank);
      a_write_shadow : assert (!wr_en || wr_addr[TABLE_ADDR_W-1] == !bank);
      a_write_commit :
      assert (!wr_en || (commit_end && pready && !pslverr
          && wr_addr[PROG_IDX_W-1:0] == i_pwdata[PROG_IDX_W-1:0]));
      a_write_rules : assert (!wr_en || rules_ok);
      a_write_word : assert (!wr_en || word_ok);
    end
  end

  // Induction lemmas on the staging buffer
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_staged_slot : assert (slot_ok);
      a_staged_policy : assert (policy_ok);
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
    end else if (access && pready && !transfer_r[SLOT_W]) begin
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
    if (started && i_rst_n) begin
      c_commit_written : cover (commit_end && pready && !pslverr && wr_en);
    end
  end
`else
  // Reach a refused COMMIT, a READBACK to its end and a second SWAP
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      c_commit_refused : cover (commit_end && pready && pslverr);
      c_readback_end :
      cover (access && i_paddr[APB_ADDR_W-1:2] == REG_READBACK && pready && wait_count == 2'd2);
      c_second_swap : cover (swap && bank);
    end
  end
`endif

endmodule
