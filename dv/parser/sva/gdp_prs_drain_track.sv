// Packet generation observer

module gdp_prs_drain_track
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB port of the register file
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic                  i_pready,

    // Turns of the ingress
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_advance,
    input logic               i_win_valid,

    output logic                  o_gen,
    output logic                  o_pend_valid,
    output logic                  o_pend_gen,
    output logic [NUM_STAGES-1:0] o_x_valid,
    output logic [NUM_STAGES-1:0] o_x_gen,
    output logic [NUM_STAGES-1:0] o_y_valid,
    output logic [NUM_STAGES-1:0] o_y_gen,
    output logic                  o_old,
    output logic                  o_new
);

  localparam logic [APB_ADDR_W-3:0] REG_START = 10'h003;

  logic                  start_write;
  logic                  enter_x;
  logic                  enter_y;
  logic                  move_x;
  logic                  move_y;
  logic                  gen_r;
  logic                  pend_valid_r;
  logic                  pend_gen_r;
  logic [NUM_STAGES-1:0] x_valid_r;
  logic [NUM_STAGES-1:0] x_gen_r;
  logic [NUM_STAGES-1:0] y_valid_r;
  logic [NUM_STAGES-1:0] y_gen_r;

  // Follow START.GEN from the completed writes alone
  assign start_write = i_psel & i_penable & i_pready & i_pwrite & i_pstrb[1]
      & (i_paddr[APB_ADDR_W-1:2] == REG_START);

  // Decode the hand-offs and the moves between stages
  assign enter_x = i_win_valid & i_advance & (i_phase == PH_X_WINDOW);
  assign enter_y = i_win_valid & i_advance & (i_phase == PH_Y_HANDOFF);
  assign move_x = i_advance & (i_phase == PH_X_STATE);
  assign move_y = i_advance & (i_phase == PH_Y_HANDOFF);

  // Tag each packet with the generation of its turn and carry the tag along
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r        <= 1'b0;
      pend_valid_r <= 1'b0;
      pend_gen_r   <= 1'b0;
      x_valid_r    <= '0;
      x_gen_r      <= '0;
      y_valid_r    <= '0;
      y_gen_r      <= '0;
    end else begin
      if (start_write) begin
        gen_r <= i_pwdata[8];
      end

      if (enter_x) begin
        pend_valid_r <= 1'b1;
        pend_gen_r   <= gen_r;
      end else if (move_x) begin
        pend_valid_r <= 1'b0;
      end

      if (move_x) begin
        x_valid_r <= {x_valid_r[NUM_STAGES-2:0], pend_valid_r};
        x_gen_r   <= {x_gen_r[NUM_STAGES-2:0], pend_gen_r};
      end

      if (move_y) begin
        y_valid_r <= {y_valid_r[NUM_STAGES-2:0], enter_y};
        y_gen_r   <= {y_gen_r[NUM_STAGES-2:0], gen_r};
      end
    end
  end

  // Find packets of the old and of the current generation
  always_comb begin
    logic [NUM_STAGES-1:0] x_old;
    logic [NUM_STAGES-1:0] y_old;
    x_old = x_gen_r ^ {NUM_STAGES{gen_r}};
    y_old = y_gen_r ^ {NUM_STAGES{gen_r}};
    o_old = (pend_valid_r & (pend_gen_r != gen_r)) | (|(x_valid_r & x_old))
        | (|(y_valid_r & y_old));
    o_new = (|(x_valid_r & ~x_old)) | (|(y_valid_r & ~y_old));
  end

  assign o_gen = gen_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend_gen = pend_gen_r;
  assign o_x_valid = x_valid_r;
  assign o_x_gen = x_gen_r;
  assign o_y_valid = y_valid_r;
  assign o_y_gen = y_gen_r;

endmodule
