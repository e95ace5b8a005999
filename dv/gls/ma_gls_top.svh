// Match-action stage gate-level testbench ports and clock

  // Ports of the netlist
  reg i_clk;
  reg i_rst_n;
  reg i_test_enable;
  reg i_phv_valid;
  reg [PHV_W-1:0] i_phv_data;
  reg [31:0] i_phv_bitmap;
  reg [3:0] i_phv_prog;
  reg [7:0] i_phv_offset;
  reg [15:0] i_phv_l4_csum;
  reg [15:0] i_phv_l4_sum;
  reg i_phv_error;
  reg i_phv_ready;
  reg i_psel;
  reg i_penable;
  reg i_pwrite;
  reg [11:0] i_paddr;
  reg [31:0] i_pwdata;
  reg [3:0] i_pstrb;
  reg [2:0] i_pprot;

  wire o_phv_ready;
  wire o_phv_valid;
  wire [PHV_W-1:0] o_phv_data;
  wire [31:0] o_phv_bitmap;
  wire [3:0] o_phv_prog;
  wire [7:0] o_phv_offset;
  wire [15:0] o_phv_l4_csum;
  wire [15:0] o_phv_l4_sum;
  wire o_phv_error;
  wire [31:0] o_prdata;
  wire o_pready;
  wire o_pslverr;

  gdp_ma_top dut (.*);

  // Run the clock
  initial begin
    i_clk = 1'b0;
    forever #(PERIOD / 2) i_clk = ~i_clk;
  end
