// Match-action stage gate-level RAM wrapper check

`timescale 1ns / 1ps

// Drive one synthesized RAM wrapper and compare its reads with a registered-read memory
module ma_gls_regfile_port #(
    parameter integer ADDR_W = 8,
    parameter integer WIDTH = 64,
    parameter integer CYCLES = 3000,
    parameter integer SEED = 1,
    parameter integer CHECK_IDLE = 1
) (
    input i_clk,
    input i_start,
    output reg o_ren,
    output reg [ADDR_W-1:0] o_raddr,
    input [WIDTH-1:0] i_rdata,
    output reg o_wen,
    output reg [ADDR_W-1:0] o_waddr,
    output reg [WIDTH-1:0] o_wdata,
    output reg o_done,
    output integer o_checks,
    output integer o_errors
);

  localparam integer DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] memory[DEPTH];
  reg [WIDTH-1:0] want;
  reg read_last;
  integer seed;
  integer cycle;
  integer reads;
  integer idles;
  integer lane;

  initial begin
    seed = SEED;
    o_ren = 1'b0;
    o_wen = 1'b0;
    o_raddr = '0;
    o_waddr = '0;
    o_wdata = '0;
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    reads = 0;
    idles = 0;
    read_last = 1'b0;
    want = {WIDTH{1'bx}};
    wait (i_start === 1'b1);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      // Drive a random read and write, never to the same row in one cycle
      // Every row is written once in the first cycles, so that most reads return known data.
      @(negedge i_clk);
      o_ren   = ($random(seed) & 3) != 0;
      o_wen   = cycle < DEPTH || ($random(seed) & 1) != 0;
      o_raddr = $random(seed);
      o_waddr = (cycle < DEPTH) ? cycle : $random(seed);
      if (o_wen && o_ren && o_waddr == o_raddr) o_waddr = o_raddr ^ 1'b1;
      for (lane = 0; lane < WIDTH; lane = lane + 32) o_wdata[lane+:32] = $random(seed);

      // Take the expected read and write at the edge
      @(posedge i_clk);
      read_last = o_ren;
      want = o_ren ? memory[o_raddr] : {WIDTH{1'bx}};
      if (o_wen) memory[o_waddr] = o_wdata;

      // Check the data one cycle after the read, and unknown data after a cycle without one
      #1;
      if (read_last || CHECK_IDLE) begin
        o_checks = o_checks + 1;
        if (read_last) reads = reads + 1;
        else idles = idles + 1;
        if (i_rdata !== want) begin
          o_errors = o_errors + 1;
          if (o_errors <= 5)
            $display(
                "gls regfile: %0d x %0d, cycle %0d, %s: data %h, expected %h",
                DEPTH,
                WIDTH,
                cycle,
                read_last ? "read" : "no read",
                i_rdata,
                want
            );
        end
      end
    end
    $display("gls regfile: %0d x %0d wrapper, %0d cycles, %0d reads and %0d idle cycles checked",
             DEPTH, WIDTH, CYCLES, reads, idles);
    o_ren  = 1'b0;
    o_wen  = 1'b0;
    o_done = 1'b1;
  end

endmodule

module ma_gls_regfile;

  localparam integer PERIOD = 10;

  reg i_clk;
  reg start;
  wire [2:0] done;
  integer checks[3];
  integer errors[3];

  wire way_ren;
  wire way_wen;
  wire [7:0] way_raddr;
  wire [7:0] way_waddr;
  wire [163:0] way_rdata;
  wire [163:0] way_wdata;
  wire array_ren;
  wire array_wen;
  wire [8:0] array_raddr;
  wire [8:0] array_waddr;
  wire [63:0] array_rdata;
  wire [63:0] array_wdata;
  wire table_ren;
  wire table_wen;
  wire [4:0] table_raddr;
  wire [4:0] table_waddr;
  wire [418:0] table_rdata;
  wire [418:0] table_wdata;

  // Match way A on 128x64 tiles
  \gdp_rf_128x64$gdp_ma_top.u_match.g_way[0].u_way u_way (
      .i_clk  (i_clk),
      .i_ren  (way_ren),
      .i_raddr(way_raddr),
      .o_rdata(way_rdata),
      .i_wen  (way_wen),
      .i_waddr(way_waddr),
      .i_wdata(way_wdata)
  );

  ma_gls_regfile_port #(
      .ADDR_W(8),
      .WIDTH (164),
      .SEED  (11)
  ) u_way_port (
      .i_clk(i_clk),
      .i_start(start),
      .o_ren(way_ren),
      .o_raddr(way_raddr),
      .i_rdata(way_rdata),
      .o_wen(way_wen),
      .o_waddr(way_waddr),
      .o_wdata(way_wdata),
      .o_done(done[0]),
      .o_checks(checks[0]),
      .o_errors(errors[0])
  );

  // Register array 0 on 128x64 tiles
  \gdp_rf_128x64$gdp_ma_top.u_salu.g_array[0].u_array u_array (
      .i_clk  (i_clk),
      .i_ren  (array_ren),
      .i_raddr(array_raddr),
      .o_rdata(array_rdata),
      .i_wen  (array_wen),
      .i_waddr(array_waddr),
      .i_wdata(array_wdata)
  );

  ma_gls_regfile_port #(
      .ADDR_W(9),
      .WIDTH (64),
      .SEED  (23)
  ) u_array_port (
      .i_clk(i_clk),
      .i_start(start),
      .o_ren(array_ren),
      .o_raddr(array_raddr),
      .i_rdata(array_rdata),
      .o_wen(array_wen),
      .o_waddr(array_waddr),
      .o_wdata(array_wdata),
      .o_done(done[1]),
      .o_checks(checks[1]),
      .o_errors(errors[1])
  );

  // Action table on 32x46 tiles, checked after reads only
  \gdp_rf_1r1w$gdp_ma_top.u_action.u_table u_table (
      .i_clk  (i_clk),
      .i_ren  (table_ren),
      .i_raddr(table_raddr),
      .o_rdata(table_rdata),
      .i_wen  (table_wen),
      .i_waddr(table_waddr),
      .i_wdata(table_wdata)
  );

  ma_gls_regfile_port #(
      .ADDR_W(5),
      .WIDTH(419),
      .SEED(37),
      .CHECK_IDLE(0)
  ) u_table_port (
      .i_clk(i_clk),
      .i_start(start),
      .o_ren(table_ren),
      .o_raddr(table_raddr),
      .i_rdata(table_rdata),
      .o_wen(table_wen),
      .o_waddr(table_waddr),
      .o_wdata(table_wdata),
      .o_done(done[2]),
      .o_checks(checks[2]),
      .o_errors(errors[2])
  );

  initial begin
    i_clk = 1'b0;
    forever #(PERIOD / 2) i_clk = ~i_clk;
  end

  initial begin
    start = 1'b0;
    $display("gls regfile: RAM wrappers of the netlist on the macro models, one-cycle reads");
    repeat (2) @(negedge i_clk);
    start = 1'b1;
    wait (done === 3'b111);
    $display("gls regfile: %0d passed, %0d failed",
             checks[0] + checks[1] + checks[2] - errors[0] - errors[1] - errors[2],
             errors[0] + errors[1] + errors[2]);
    if (errors[0] + errors[1] + errors[2] == 0 && checks[0] > 0) $finish;
    else $fatal(1, "gls regfile: failed");
  end

endmodule
