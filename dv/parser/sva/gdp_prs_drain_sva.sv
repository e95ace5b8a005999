// Parser generation drain concurrent assertions

module gdp_prs_drain_sva
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB port
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic                  i_pready,
    input logic [APB_DATA_W-1:0] i_prdata,

    // Turns and STATUS.DRAIN
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_advance,
    input logic               i_win_valid,
    input logic               i_drain,

    // Generation bookkeeping of the design
    input logic                  i_start_gen,
    input logic                  i_pending,
    input logic                  i_pending_gen,
    input logic [NUM_STAGES-1:0] i_valid_x,
    input logic [NUM_STAGES-1:0] i_gen_x,
    input logic [NUM_STAGES-1:0] i_valid_y,
    input logic [NUM_STAGES-1:0] i_gen_y
);

  localparam logic [APB_ADDR_W-3:0] REG_STATUS = 10'h002;

  logic                  gen;
  logic                  pend_valid;
  logic                  pend_gen;
  logic [NUM_STAGES-1:0] x_valid;
  logic [NUM_STAGES-1:0] x_gen;
  logic [NUM_STAGES-1:0] y_valid;
  logic [NUM_STAGES-1:0] y_gen;
  logic                  old;
  logic                  current;
  logic                  status_setup;
  logic                  switched_r;

  // Tag every packet at its turn
  gdp_prs_drain_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pready    (i_pready),
      .i_phase     (i_phase),
      .i_advance   (i_advance),
      .i_win_valid (i_win_valid),
      .o_gen       (gen),
      .o_pend_valid(pend_valid),
      .o_pend_gen  (pend_gen),
      .o_x_valid   (x_valid),
      .o_x_gen     (x_gen),
      .o_y_valid   (y_valid),
      .o_y_gen     (y_gen),
      .o_old       (old),
      .o_new       (current)
  );

  assign status_setup = i_psel & ~i_penable & (i_paddr[APB_ADDR_W-1:2] == REG_STATUS);

  // Check DRAIN in every cycle and in a STATUS read
  a_drain_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old |-> i_drain);
  a_drain_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !old |-> !i_drain);
  a_status_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_setup |=> i_prdata[1] == $past(
      old
  ));

  // Check the lemmas of the proof
  a_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_gen == gen);
  a_pend_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pending == pend_valid);
  a_pend_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_valid |-> i_pending_gen == pend_gen);
  a_pend_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid |-> i_phase == PH_X_STATE);

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_lemma
    a_x_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid_x[stage] == x_valid[stage]);
    a_x_gen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        x_valid[stage] |-> i_gen_x[stage] == x_gen[stage]);
    a_y_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid_y[stage] == y_valid[stage]);
    a_y_gen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        y_valid[stage] |-> i_gen_y[stage] == y_gen[stage]);
  end

  // Note a DRAIN that began under traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
    end else if (old && current) begin
      switched_r <= 1'b1;
    end
  end

  // Reach DRAIN clearing as the last old packet leaves
  c_drain_clears :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) switched_r && $fell(
      old
  ) && $stable(
      gen
  ) && current);

endmodule

bind gdp_parser_top gdp_prs_drain_sva u_drain_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .i_pready(o_pready),
    .i_prdata(o_prdata),
    .i_phase(phase),
    .i_advance(advance),
    .i_win_valid(ingress_win_valid),
    .i_drain(u_regs.drain),
    .i_start_gen(start.gen),
    .i_pending(u_ingress.pending_x_r),
    .i_pending_gen(u_ingress.hold_r.start.gen),
    .i_valid_x({
      g_stage[4].u_stage.valid_x_r,
      g_stage[3].u_stage.valid_x_r,
      g_stage[2].u_stage.valid_x_r,
      g_stage[1].u_stage.valid_x_r,
      g_stage[0].u_stage.valid_x_r
    }),
    .i_gen_x({
      g_stage[4].u_stage.state_x_r.gen,
      g_stage[3].u_stage.state_x_r.gen,
      g_stage[2].u_stage.state_x_r.gen,
      g_stage[1].u_stage.state_x_r.gen,
      g_stage[0].u_stage.state_x_r.gen
    }),
    .i_valid_y({
      g_stage[4].u_stage.valid_y_r,
      g_stage[3].u_stage.valid_y_r,
      g_stage[2].u_stage.valid_y_r,
      g_stage[1].u_stage.valid_y_r,
      g_stage[0].u_stage.valid_y_r
    }),
    .i_gen_y({
      g_stage[4].u_stage.state_y_r.gen,
      g_stage[3].u_stage.state_y_r.gen,
      g_stage[2].u_stage.state_y_r.gen,
      g_stage[1].u_stage.state_y_r.gen,
      g_stage[0].u_stage.state_y_r.gen
    })
);
