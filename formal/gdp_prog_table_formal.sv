// Program table proof harness

module gdp_prog_table_formal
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
    input logic                          i_phv_valid,
    input logic         [PROG_IDX_W-1:0] i_phv_prog,
    input logic                          i_pkt_in,
    input frame_event_t                  i_frame_event,
    input logic                          i_idle,
    input logic                          i_pick
);

  logic                                    started;
  logic                                    fire;
  logic  [TABLE_ADDR_W-1:0]                entry_addr;
  prog_t                                   entry;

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
  prog_t                                   rb_prog;
  logic                                    wr_en;
  logic  [TABLE_ADDR_W-1:0]                wr_addr;
  prog_t                                   wr_prog;
  prog_t                                   prog;

  logic  [             1:0]                wait_count;
  logic                                    bank;
  logic                                    swap;
  logic                                    serving;
  logic                                    fire_bank_r;
  prog_t                                   expect_prog;

  gdp_apb_regs u_apb_regs (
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
      .i_rb_prog    (rb_prog),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_prog    (wr_prog),
      .i_pkt_in     (i_pkt_in),
      .i_frame_event(i_frame_event),
      .i_idle       (i_idle)
  );

  // Packet reads are addressed as the top level does
  gdp_prog_table u_prog_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (fire),
      .i_rd_addr({active_bank, i_phv_prog}),
      .o_prog   (prog),
      .i_rb_en  (rb_en),
      .i_rb_addr(rb_addr),
      .o_rb_prog(rb_prog),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_prog(wr_prog)
  );

  gdp_apb_regs_track u_regs_track (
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
      .i_rb_prog     (rb_prog),
      .i_slot        ('0),
      .i_stage_slot  ('0),
      .i_stage_policy('0),
      .i_wr_prog     ('0),
      .o_wait        (wait_count),
      .o_bank        (bank),
      .o_swap        (swap),
      .o_commit_end  (),
      .o_rules_ok    (),
      .o_slot_ok     (),
      .o_policy_ok   (),
      .o_word_ok     ()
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
      .i_pready_r     (u_apb_regs.pready_r),
      .i_commit_write (u_apb_regs.commit_write_r),
      .i_readback_read(u_apb_regs.readback_read_r),
      .i_readback_load(u_apb_regs.readback_load_r),
      .o_started      (started)
  );

  // The PHV port takes a PHV only while enabled and out of a READBACK hold
  assign fire = i_phv_valid & enable & ~rb_hold & i_rst_n;

  // Name the entry of the bank that the specification makes active
  assign entry_addr = {bank, i_phv_prog};
  assign entry = u_prog_table.u_array.g_model.mem_r[entry_addr][PROG_BITS-1:0];

  gdp_prog_table_track u_table_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_fire   (fire),
      .i_entry  (entry),
      .i_pick   (i_pick),
      .o_serving(serving),
      .o_expect (expect_prog)
  );

  // Remember the bank of the picked packet's read
  always_ff @(posedge i_clk) begin
    if (fire && i_pick) begin
      fire_bank_r <= bank;
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_bank_model : assert (active_bank == bank);
      a_packet_word : assert (!serving || prog == expect_prog);
    end
  end

  // Induction lemmas on the read register and the capture register
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_read_word :
      assert (!(serving && u_prog_table.pkt_read_r)
          || u_prog_table.u_array.g_model.rdata_r[PROG_BITS-1:0] == expect_prog);
      a_captured_word :
      assert (!(serving && !u_prog_table.pkt_read_r) || u_prog_table.capture_r == expect_prog);
    end
  end

  // Reach a packet read in a SWAP cycle and a word held across a READBACK
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      c_fire_with_swap : cover (fire && swap);
      c_served_after_swap : cover (serving && !fire && fire_bank_r != bank);
      c_held_over_readback : cover (serving && rb_en);
    end
  end

endmodule
