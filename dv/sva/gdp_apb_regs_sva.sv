// Register file concurrent assertions

module gdp_apb_regs_sva
  import gdp_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_psel,
    input logic                     i_penable,
    input logic                     i_pwrite,
    input logic  [  APB_ADDR_W-1:0] i_paddr,
    input logic  [  APB_DATA_W-1:0] i_pwdata,
    input logic  [             3:0] i_pstrb,
    input logic                     i_pready,
    input logic                     i_pslverr,
    input logic                     i_active_bank,
    input prog_t                    i_rb_prog,
    input logic                     i_wr_en,
    input logic  [TABLE_ADDR_W-1:0] i_wr_addr,
    input prog_t                    i_wr_prog,

    // Staging buffer and response registers named by the induction lemmas
    input logic    [NUM_SLOTS-1:0][21:0] i_stage_slot,
    input policy_t                       i_stage_policy,
    input logic                          i_pready_r,
    input logic                          i_commit_write,
    input logic                          i_readback_read,
    input logic                          i_readback_load
);

  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;
  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;

  logic                 access;
  logic [          1:0] wait_count;
  logic                 bank;
  logic                 commit_end;
  logic [NUM_SLOTS-1:0] rules_ok;
  logic [NUM_SLOTS-1:0] slot_ok;
  logic [NUM_SLOTS-1:0] policy_ok;
  logic [NUM_SLOTS-1:0] word_ok;
  logic                 setup_r;
  logic                 command_setup_r;

  // Follow every staged slot
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic [1:0] o_wait;
    logic       o_bank;
    logic       o_commit_end;

    gdp_apb_regs_track u_track (
        .*,
        .i_slot      (SLOT_W'(s)),
        .i_stage_slot(i_stage_slot[s]),
        .o_swap      (),
        .o_rules_ok  (rules_ok[s]),
        .o_slot_ok   (slot_ok[s]),
        .o_policy_ok (policy_ok[s]),
        .o_word_ok   (word_ok[s])
    );

    if (s == 0) begin : g_first
      assign wait_count = o_wait;
      assign bank = o_bank;
      assign commit_end = o_commit_end;
    end
  end

  assign access = i_psel & i_penable;

  // Note a setup phase and whether it starts a COMMIT or READBACK
  always_ff @(posedge i_clk) begin
    setup_r <= i_rst_n & i_psel & ~i_penable;
    command_setup_r <= i_pwrite & i_pstrb[0]
        & ((i_paddr[APB_ADDR_W-1:2] == REG_COMMIT) | (i_paddr[APB_ADDR_W-1:2] == REG_READBACK));
  end

  // Check the properties
  a_ready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && !i_pready |-> wait_count != 2'd2);
  a_bank_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active_bank == bank);
  a_write_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> i_wr_addr[TABLE_ADDR_W-1] == !bank);
  a_write_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> commit_end && i_pready && !i_pslverr
          && i_wr_addr[PROG_IDX_W-1:0] == i_pwdata[PROG_IDX_W-1:0]);
  a_write_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> &rules_ok);
  a_write_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> &word_ok);

  // Check the induction lemmas
  a_staged_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_ok);
  a_staged_policy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &policy_ok);
  a_wait_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_readback_read |-> !i_pready_r);
  a_commit_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_write |-> i_pready_r);
  a_readback_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_readback_load |-> i_pready_r);
  a_wait_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pready_r || i_readback_read || (setup_r && command_setup_r));
  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_r |-> !i_commit_write && !i_readback_read && !i_readback_load);
  a_setup_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_r |-> i_pready_r == !command_setup_r);

endmodule

bind gdp_apb_regs gdp_apb_regs_sva u_apb_regs_sva (
    .*,
    .i_pready       (o_pready),
    .i_pslverr      (o_pslverr),
    .i_active_bank  (o_active_bank),
    .i_wr_en        (o_wr_en),
    .i_wr_addr      (o_wr_addr),
    .i_wr_prog      (o_wr_prog),
    .i_stage_slot   (stage_slot_r),
    .i_stage_policy (stage_policy_r),
    .i_pready_r     (pready_r),
    .i_commit_write (commit_write_r),
    .i_readback_read(readback_read_r),
    .i_readback_load(readback_load_r)
);
