// Parser register file COMMIT and READBACK proof harness

module gdp_prs_apb_regs_formal
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_psel,
    input logic                        i_penable,
    input logic                        i_pwrite,
    input logic       [APB_ADDR_W-1:0] i_paddr,
    input logic       [APB_DATA_W-1:0] i_pwdata,
    input logic       [           3:0] i_pstrb,
    input logic       [           2:0] i_pprot,
    input entry_t                      i_read_entry,
    input logic                        i_ingress_idle,
    input logic       [NUM_STAGES-1:0] i_stage_busy,
    input logic                        i_extract_busy,
    input logic                        i_csum_busy,
    input logic                        i_out_busy,
    input logic                        i_ingress_old_gen,
    input logic       [NUM_STAGES-1:0] i_old_gen,
    input logic                        i_pkt_in,
    input prs_event_t                  i_phv_event
);

  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;
  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;

  // Request fields held through an access
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0]            strobe;
  } request_t;

  logic                       started_r = 1'b0;
  logic                       setup_r;
  logic                       waiting_r;
  logic     [            2:0] commit_r;
  logic     [            1:0] commits_r;
  logic                       access;
  logic                       done;
  logic                       first_access;
  logic                       commit_access;
  logic                       readback_access;
  request_t                   request;
  request_t                   request_r;

  logic     [ APB_DATA_W-1:0] o_prdata;
  logic                       o_pready;
  logic                       o_pslverr;
  logic                       o_enable;
  start_t                     o_start;
  logic     [ PROG_IDX_W-1:0] o_default_prog;
  logic     [ PROG_IDX_W-1:0] o_error_prog;
  logic                       o_commit;
  logic     [ENTRY_IDX_W-1:0] o_commit_idx;
  entry_t                     o_commit_entry;
  logic     [ENTRY_IDX_W-1:0] o_read_idx;

  gdp_prs_apb_regs u_dut (.*);

  // Decode the transfer in progress
  assign access = i_psel & i_penable;
  assign done = access & o_pready;
  assign first_access = access & setup_r;
  assign request = '{write: i_pwrite, addr: i_paddr, data: i_pwdata, strobe: i_pstrb};
  assign commit_access = access && i_pwrite && i_pstrb[0] && i_paddr[APB_ADDR_W-1:2] == REG_COMMIT;
  assign readback_access = access && i_pwrite && i_pstrb[0]
      && i_paddr[APB_ADDR_W-1:2] == REG_READBACK;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    setup_r   <= i_rst_n & i_psel & ~i_penable;
    waiting_r <= i_rst_n & access & ~o_pready;
    request_r <= request;
  end

  // Keep the last three commit cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= '0;
    end else begin
      commit_r <= {commit_r[1:0], o_commit};
    end
  end

  // Count the commits of the transfer in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !access || o_pready) begin
      commits_r <= '0;
    end else if (o_commit && commits_r != '1) begin
      commits_r <= commits_r + 1'b1;
    end
  end

  // Start in reset and follow the APB master rules
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      m_idle_in_reset : assume (!i_psel);
    end
    m_enable_selected : assume (!i_penable || i_psel);
    if (started_r && i_rst_n) begin
      m_access_after_setup : assume (!access || setup_r || waiting_r);
      m_setup_then_access : assume (!setup_r || (access && request == request_r));
      m_wait_holds : assume (!waiting_r || (access && request == request_r));
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_commit_spacing : assert (!(o_commit && |commit_r[1:0]));
      a_commit_in_access : assert (!o_commit || (commit_access && !o_pready));
      a_commit_ends : assert (!commit_r[0] || o_pready);
      a_commit_first_wait : assert (!(first_access && commit_access && o_pready));
      a_commit_once : assert (!done || commits_r == 2'(commit_access));
      a_commit_prompt : assert (!(first_access && commit_access) || o_commit);
      a_commit_index : assert (!o_commit || o_commit_idx == i_pwdata[ENTRY_IDX_W-1:0]);
      a_readback_after_action : assert (!(done && readback_access && commit_r[0]));
      a_wait_cause : assert (!(access && !o_pready) || (commit_access && first_access));
      a_wait_ends : assert (!waiting_r || o_pready);
    end
  end

  // Reach a COMMIT and a READBACK at the earliest cycle after an earlier COMMIT
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_commit_after_commit : cover (o_commit && commit_r[2]);
      c_readback_after_commit : cover (done && readback_access && commit_r[2]);
    end
  end

endmodule
