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

  logic                     fire;
  logic  [TABLE_ADDR_W-1:0] entry_addr;
  prog_t                    entry;

  logic                     o_started;
  logic                     o_pready;
  logic                     o_pslverr;
  logic                     o_enable;
  logic                     o_active_bank;
  logic                     o_rb_hold;
  logic                     o_rb_en;
  logic  [TABLE_ADDR_W-1:0] o_rb_addr;
  prog_t                    o_rb_prog;
  logic                     o_wr_en;
  logic  [TABLE_ADDR_W-1:0] o_wr_addr;
  prog_t                    o_wr_prog;
  prog_t                    o_prog;

  logic  [             1:0] o_wait;
  logic                     o_bank;
  logic                     o_swap;
  logic                     o_serving;
  logic                     fire_bank_r;
  prog_t                    o_expect;

  // Run the register file under the APB master rules
  gdp_apb_port_formal u_port (
      .*,
      .i_rb_prog(o_rb_prog)
  );

  // Packet reads are addressed as the top level does
  gdp_prog_table u_prog_table (
      .*,
      .i_rd_en  (fire),
      .i_rd_addr({o_active_bank, i_phv_prog}),
      .i_rb_en  (o_rb_en),
      .i_rb_addr(o_rb_addr),
      .i_wr_en  (o_wr_en),
      .i_wr_addr(o_wr_addr),
      .i_wr_prog(o_wr_prog)
  );

  gdp_apb_regs_track u_regs_track (
      .*,
      .i_pready      (o_pready),
      .i_pslverr     (o_pslverr),
      .i_rb_prog     (o_rb_prog),
      .i_slot        ('0),
      .i_stage_slot  ('0),
      .i_stage_policy('0),
      .i_wr_prog     ('0),
      .o_commit_end  (),
      .o_rules_ok    (),
      .o_slot_ok     (),
      .o_policy_ok   (),
      .o_word_ok     ()
  );

  // The PHV port takes a PHV only while enabled and out of a READBACK hold
  assign fire = i_phv_valid & o_enable & ~o_rb_hold & i_rst_n;

  // Name the entry of the bank that the specification makes active
  assign entry_addr = {o_bank, i_phv_prog};
  assign entry = u_prog_table.u_array.g_model.mem_r[entry_addr][PROG_BITS-1:0];

  gdp_prog_table_track u_table_track (
      .*,
      .i_fire (fire),
      .i_entry(entry)
  );

  // Remember the bank of the picked packet's read
  always_ff @(posedge i_clk) begin
    if (fire && i_pick) begin
      fire_bank_r <= o_bank;
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      a_bank_model : assert (o_active_bank == o_bank);
      a_packet_word : assert (!o_serving || o_prog == o_expect);
    end
  end

  // Induction lemmas on the read register and the capture register
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      a_read_word :
      assert (!(o_serving && u_prog_table.pkt_read_r)
          || u_prog_table.u_array.g_model.rdata_r[PROG_BITS-1:0] == o_expect);
      a_captured_word :
      assert (!(o_serving && !u_prog_table.pkt_read_r) || u_prog_table.capture_r == o_expect);
    end
  end

  // Reach a packet read in a SWAP cycle and a word held across a READBACK
  always_ff @(posedge i_clk) begin
    if (o_started && i_rst_n) begin
      c_fire_with_swap : cover (fire && o_swap);
      c_served_after_swap : cover (o_serving && !fire && fire_bank_r != o_bank);
      c_held_over_readback : cover (o_serving && o_rb_en);
    end
  end

endmodule
