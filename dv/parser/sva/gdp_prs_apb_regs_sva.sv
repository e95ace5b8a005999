// Parser register file COMMIT and READBACK concurrent assertions

module gdp_prs_apb_regs_sva
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic [ APB_ADDR_W-1:0] i_paddr,
    input logic [ APB_DATA_W-1:0] i_pwdata,
    input logic [            3:0] i_pstrb,
    input logic                   i_pready,
    input logic                   i_commit,
    input logic [ENTRY_IDX_W-1:0] i_commit_idx
);

  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;
  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;

  logic       access;
  logic       done;
  logic       setup_r;
  logic       first_access;
  logic       commit_access;
  logic       readback_access;
  logic [1:0] commits_r;

  // Decode the transfer in progress
  assign access = i_psel & i_penable;
  assign done = access & i_pready;
  assign first_access = access & setup_r;
  assign commit_access = access && i_pwrite && i_pstrb[0] && i_paddr[APB_ADDR_W-1:2] == REG_COMMIT;
  assign readback_access = access && i_pwrite && i_pstrb[0]
      && i_paddr[APB_ADDR_W-1:2] == REG_READBACK;

  // Mark the setup cycle
  always_ff @(posedge i_clk) begin
    setup_r <= i_rst_n & i_psel & ~i_penable;
  end

  // Count the commits of the transfer in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !access || i_pready) begin
      commits_r <= '0;
    end else if (i_commit && commits_r != '1) begin
      commits_r <= commits_r + 1'b1;
    end
  end

  // Keep commits apart for the TCAM's one pending action
  a_commit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> !i_commit);

  // Check the properties
  a_commit_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> commit_access && !i_pready);
  a_commit_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> i_pready);
  a_commit_first_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_access && first_access |-> !i_pready);
  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> commits_r == 2'(commit_access));
  a_commit_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_access && first_access |-> i_commit);
  a_commit_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> i_commit_idx == i_pwdata[ENTRY_IDX_W-1:0]);
  a_readback_after_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done && readback_access |-> !$past(
      i_commit
  ));
  a_wait_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && !i_pready |-> commit_access && first_access);
  a_wait_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && !i_pready |=> i_pready);

endmodule

bind gdp_prs_apb_regs gdp_prs_apb_regs_sva u_apb_regs_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_paddr     (i_paddr),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_pready    (o_pready),
    .i_commit    (o_commit),
    .i_commit_idx(o_commit_idx)
);
