// Parser gate-level testbench ports and clock

  // Ports of the netlist
  reg i_clk;
  reg i_rst_n;
  reg i_test_enable;
  reg i_s_tvalid;
  reg [BEAT_W-1:0] i_s_tdata;
  reg [BEAT_BYTES-1:0] i_s_tkeep;
  reg i_s_tlast;
  reg i_s_tuser;
  reg i_m_tready;
  reg i_phv_ready;
  reg i_psel;
  reg i_penable;
  reg i_pwrite;
  reg [11:0] i_paddr;
  reg [31:0] i_pwdata;
  reg [3:0] i_pstrb;
  reg [2:0] i_pprot;

  wire o_s_tready;
  wire o_m_tvalid;
  wire [BEAT_W-1:0] o_m_tdata;
  wire [BEAT_BYTES-1:0] o_m_tkeep;
  wire o_m_tlast;
  wire o_m_tuser;
  wire o_phv_valid;
  wire [PHV_W-1:0] o_phv_data;
  wire [31:0] o_phv_bitmap;
  wire [3:0] o_phv_prog;
  wire [7:0] o_phv_offset;
  wire [15:0] o_phv_l4_csum;
  wire [15:0] o_phv_l4_sum;
  wire o_phv_error;
  wire [CAUSE_BITS-1:0] o_phv_cause;
  wire [31:0] o_prdata;
  wire o_pready;
  wire o_pslverr;

  gdp_parser_top dut (.*);

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #(PERIOD / 2) i_clk = ~i_clk;
  end
