// Register file under the APB master rules

module gdp_apb_port_formal
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Settings and program table
    output logic                     o_enable,
    output logic                     o_active_bank,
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
    input logic         i_idle,

    output logic o_started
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

  logic     started_r = 1'b0;
  logic     setup_r;
  logic     waiting_r;
  logic     access;
  request_t request;
  request_t request_r;
  logic     command_setup;

  gdp_apb_regs u_dut (
      .*,
      .o_prdata    (),
      .o_max_len   (),
      .o_prog_valid()
  );

  // Track the APB phases
  assign access  = i_psel & i_penable;
  assign request = '{write: i_pwrite, addr: i_paddr, data: i_pwdata, strobe: i_pstrb};

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    setup_r   <= i_rst_n & i_psel & ~i_penable;
    waiting_r <= i_rst_n & access & ~o_pready;
    request_r <= request;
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

  // Tie the registered response to the phase of the access. Without these lemmas an induction
  // step can start inside a plain access with the ready low.
  assign command_setup = request_r.write && request_r.strobe[0]
      && (request_r.addr[APB_ADDR_W-1:2] == REG_COMMIT
          || request_r.addr[APB_ADDR_W-1:2] == REG_READBACK);

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_wait_read : assert (!u_dut.readback_read_r || !u_dut.pready_r);
      a_commit_ends : assert (!u_dut.commit_write_r || u_dut.pready_r);
      a_readback_ends : assert (!u_dut.readback_load_r || u_dut.pready_r);
      a_wait_cause : assert (u_dut.pready_r || u_dut.readback_read_r || (setup_r && command_setup));
      a_setup_idle :
      assert (!setup_r
          || (!u_dut.commit_write_r && !u_dut.readback_read_r && !u_dut.readback_load_r));
      a_setup_ready : assert (!setup_r || u_dut.pready_r == !command_setup);
    end
  end

  assign o_started = started_r;

endmodule
