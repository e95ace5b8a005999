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

  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;
  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;

  // Request fields held through an access
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0]            strobe;
  } request_t;

  logic                                       started_r = 1'b0;
  logic     [      SLOT_W-1:0]                slot_r;
  logic                                       setup_r;
  logic                                       waiting_r;
  request_t                                   request;
  request_t                                   request_r;

  logic     [  APB_DATA_W-1:0]                prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       enable;
  logic     [   MAX_LEN_W-1:0]                max_len;
  logic                                       active_bank;
  logic     [   NUM_BANKS-1:0][NUM_PROGS-1:0] prog_valid;
  logic                                       rb_hold;
  logic                                       rb_en;
  logic     [TABLE_ADDR_W-1:0]                rb_addr;
  logic                                       wr_en;
  logic     [TABLE_ADDR_W-1:0]                wr_addr;
  prog_t                                      wr_prog;

  logic     [             1:0]                wait_count;
  logic                                       bank;
  logic                                       swap;
  logic                                       used;
  logic     [             7:0]                base;
  logic     [             6:0]                len;
  logic     [             4:0]                index;
  logic                                       push;
  logic                                       pop;
  policy_t                                    policy;
  logic                                       rules_ok;
  logic                                       access;
  logic                                       commit_end;
  slot_t                                      written;
  logic                                       command_setup;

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
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_psel    (i_psel),
      .i_penable (i_penable),
      .i_pwrite  (i_pwrite),
      .i_paddr   (i_paddr),
      .i_pwdata  (i_pwdata),
      .i_pstrb   (i_pstrb),
      .i_pready  (pready),
      .i_pslverr (pslverr),
      .i_rb_prog (i_rb_prog),
      .i_slot    (slot_r),
      .o_wait    (wait_count),
      .o_bank    (bank),
      .o_swap    (swap),
      .o_used    (used),
      .o_base    (base),
      .o_len     (len),
      .o_index   (index),
      .o_push    (push),
      .o_pop     (pop),
      .o_policy  (policy),
      .o_rules_ok(rules_ok)
  );

  // Follow one staged slot, the same in every cycle
  always_ff @(posedge i_clk) begin
    slot_r <= slot_r;
  end

  // Track the APB phases
  assign access  = i_psel & i_penable;
  assign request = '{write: i_pwrite, addr: i_paddr, data: i_pwdata, strobe: i_pstrb};

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    setup_r   <= i_rst_n & i_psel & ~i_penable;
    waiting_r <= i_rst_n & access & ~pready;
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

  // Second access cycle of a COMMIT with its strobe
  assign commit_end = access && i_pwrite && i_paddr[APB_ADDR_W-1:2] == REG_COMMIT && i_pstrb[0]
      && wait_count == 2'd1;
  assign written = wr_prog.slots[slot_r];

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_ready_bound : assert (!(access && !pready && wait_count == 2'd2));
      a_bank_model : assert (active_bank == bank);
      a_write_shadow : assert (!wr_en || wr_addr[TABLE_ADDR_W-1] == !bank);
      a_write_commit :
      assert (!wr_en || (commit_end && pready && !pslverr
          && wr_addr[PROG_IDX_W-1:0] == i_pwdata[PROG_IDX_W-1:0]));
      a_write_rules : assert (!wr_en || rules_ok);
      a_write_word :
      assert (!wr_en || (wr_prog.policy == policy && written.base == base
          && written.len_m1 == 6'(len - 7'd1) && written.index == index && written.push == push
          && written.pop == pop));
    end
  end

  // Induction lemmas on the staging buffer and the registered response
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
      a_staged_slot : assert (u_dut.stage_slot_r[slot_r] == {pop, push, index, len, base});
      a_staged_policy : assert (u_dut.stage_policy_r == policy);
    end
  end

  // Reach a refused COMMIT, a READBACK to its end and a second SWAP. A passed COMMIT needs all
  // 32 slots written first, about 70 cycles, which is beyond the cover depth.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_commit_refused : cover (commit_end && pready && pslverr);
      c_readback_end :
      cover (access && i_paddr[APB_ADDR_W-1:2] == REG_READBACK && pready && wait_count == 2'd2);
      c_second_swap : cover (swap && bank);
    end
  end

endmodule
