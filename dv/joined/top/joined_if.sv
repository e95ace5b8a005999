// Joined testbench links and stage APB

interface joined_if (
    input logic clk
);
  logic          stage_path;
  logic          in_hold;
  logic          out_hold;

  // Parser to stage, as the stage sees it
  logic          in_valid;
  logic          in_ready;
  logic          prs_ready;

  // Stage to deparser, as the stage sees it
  logic          out_valid;
  logic          out_ready;
  logic [1791:0] out_data;
  logic [  31:0] out_bitmap;
  logic [   3:0] out_prog;
  logic [   7:0] out_offset;
  logic [  15:0] out_l4_csum;
  logic [  15:0] out_l4_sum;
  logic          out_error;

  // Deparser PHV input
  logic          dp_valid;
  logic          dp_ready;
  logic [1867:0] dp_word;

  // Stage APB
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
endinterface
