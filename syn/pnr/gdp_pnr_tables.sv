// Register file and program table layout wrapper

module gdp_pnr_tables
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
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Settings for the packet pipeline
    output logic                                o_enable,
    output logic [MAX_LEN_W-1:0]                o_max_len,
    output logic                                o_active_bank,
    output logic [NUM_BANKS-1:0][NUM_PROGS-1:0] o_prog_valid,
    output logic                                o_rb_hold,

    // Program read on the PHV handshake
    input  logic                   i_rd_en,
    input  logic  [PROG_IDX_W-1:0] i_phv_prog,
    output prog_t                  o_prog,

    // Events and status
    input logic         i_pkt_in,
    input frame_event_t i_frame_event,
    input logic         i_idle
);

  logic                     active_bank;
  logic                     rb_en;
  logic  [TABLE_ADDR_W-1:0] rb_addr;
  prog_t                    rb_prog;
  logic                     wr_en;
  logic  [TABLE_ADDR_W-1:0] wr_addr;
  prog_t                    wr_prog;

  assign o_active_bank = active_bank;

  // Register file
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
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_enable     (o_enable),
      .o_max_len    (o_max_len),
      .o_active_bank(active_bank),
      .o_prog_valid (o_prog_valid),
      .o_rb_hold    (o_rb_hold),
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

  // Program table with its tiles
  gdp_prog_table u_prog_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr({active_bank, i_phv_prog}),
      .o_prog   (o_prog),
      .i_rb_en  (rb_en),
      .i_rb_addr(rb_addr),
      .o_rb_prog(rb_prog),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_prog(wr_prog)
  );

endmodule
