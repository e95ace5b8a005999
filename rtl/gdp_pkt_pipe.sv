// Packet pipeline stages

module gdp_pkt_pipe
  import gdp_pkg::*;
#(
    parameter int unsigned HEAD_STAGE = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV port
    input  logic              i_phv_valid,
    output logic              o_phv_ready,
    input  logic  [PHV_W-1:0] i_phv_data,
    input  meta_t             i_phv_meta,
    output logic              o_phv_fire,

    // Holds and program state
    input logic                                i_enable,
    input logic                                i_offset_full,
    input logic                                i_rb_hold,
    input logic                                i_active_bank,
    input logic [NUM_BANKS-1:0][NUM_PROGS-1:0] i_prog_valid,

    // Stage taps for the decoder and updater
    output logic              o_advance,
    output logic  [PHV_W-1:0] o_phv_p1,
    output logic  [PHV_W-1:0] o_phv_p2,
    output meta_t             o_meta_p1,
    output logic              o_prog_ok_p1,

    // Updater results
    input patch_t [NUM_PATCHES-1:0] i_patch,
    input logic                     i_udp_zero,
    input logic                     i_len_wrap,

    // Decoder results at the head
    input logic [HDR_LEN_W-1:0] i_head_hdr_len,
    input logic                 i_head_hdr_over,

    // Head to the crossbar
    output logic                  o_head_valid,
    output logic      [PHV_W-1:0] o_head_phv,
    output pkt_ctrl_t             o_head_ctrl,
    input  logic                  i_head_take,

    // Idle flags
    input  logic i_xbar_idle,
    input  logic i_merger_idle,
    input  logic i_framer_idle,
    output logic o_idle
);

  logic                            advance;
  logic                            phv_ready;
  logic                            phv_fire;
  logic                            stage_clk;
  logic  [HEAD_STAGE:1]            stage_valid_r;
  logic  [HEAD_STAGE:1]            stage_valid_nxt;
  logic  [HEAD_STAGE:1][PHV_W-1:0] phv_r;
  meta_t [HEAD_STAGE:1]            meta_r;
  logic  [HEAD_STAGE:1]            prog_ok_r;
  logic                            udp_zero_r;
  logic                            len_wrap_r;
  logic  [   PHV_W-1:0]            phv_patched;

  // Accept a PHV when the pipeline moves
  assign advance   = ~stage_valid_r[HEAD_STAGE] | i_head_take;
  assign phv_ready = i_enable & advance & ~i_offset_full & ~i_rb_hold;
  assign phv_fire  = i_phv_valid & phv_ready & i_rst_n;

  // Move the stage valid bits
  always_comb begin
    stage_valid_nxt = stage_valid_r;
    if (advance) begin
      stage_valid_nxt = {stage_valid_r[HEAD_STAGE-1:1], phv_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= stage_valid_nxt;
    end
  end

  // Gate the stage clock with the advance
  // The PHV stage registers are the widest in the block, so a clock gate replaces their hold
  // multiplexers.
  gdp_clock_gate u_stage_gate (
      .i_clk        (i_clk),
      .i_enable     (advance),
      .i_test_enable(i_test_enable),
      .o_gclk       (stage_clk)
  );

  // Capture the PHV, sample the program's valid bit, and carry both to the head with the
  // field patches applied last
  always_ff @(posedge stage_clk) begin
    phv_r[1] <= i_phv_data;
    meta_r[1] <= i_phv_meta;
    prog_ok_r[1] <= i_prog_valid[i_active_bank][i_phv_meta.prog];
    for (int unsigned stage = 2; stage <= HEAD_STAGE; stage++) begin
      phv_r[stage] <= (stage == HEAD_STAGE) ? phv_patched : phv_r[stage-1];
      meta_r[stage] <= meta_r[stage-1];
      prog_ok_r[stage] <= prog_ok_r[stage-1];
    end
    udp_zero_r <= i_udp_zero;
    len_wrap_r <= i_len_wrap;
  end

  // Write the patch words into the PHV
  always_comb begin
    phv_patched = phv_r[HEAD_STAGE-1];
    for (int unsigned p = 0; p < NUM_PATCHES; p++) begin
      if (i_patch[p].en) begin
        phv_patched[16*i_patch[p].word+:16] = {i_patch[p].value[7:0], i_patch[p].value[15:8]};
      end
    end
  end

  // Assemble the control that rides with the first header beat
  always_comb begin
    o_head_ctrl = '0;
    o_head_ctrl.hdr_len = i_head_hdr_len;
    o_head_ctrl.offset = meta_r[HEAD_STAGE].offset;
    o_head_ctrl.err.hdr_over = i_head_hdr_over;
    // Keep the updater's causes only with a valid program, because without one the updater
    // reads a table entry that may never have been written
    o_head_ctrl.err.udp_zero = udp_zero_r & prog_ok_r[HEAD_STAGE];
    o_head_ctrl.err.len_wrap = len_wrap_r & prog_ok_r[HEAD_STAGE];
    o_head_ctrl.err.no_prog = ~prog_ok_r[HEAD_STAGE];
  end

  assign o_advance = advance;
  assign o_phv_fire = phv_fire;
  assign o_phv_p1 = phv_r[1];
  assign o_phv_p2 = phv_r[2];
  assign o_meta_p1 = meta_r[1];
  assign o_prog_ok_p1 = prog_ok_r[1];
  assign o_head_valid = stage_valid_r[HEAD_STAGE];
  assign o_head_phv = phv_r[HEAD_STAGE];
  assign o_idle = ~|stage_valid_r & i_xbar_idle & i_merger_idle & i_framer_idle;

  // Hold the ready low while in reset
  assign o_phv_ready = phv_ready & i_rst_n;

  // Assertions
`ifndef SYNTHESIS
  property p_phv_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_phv_valid && !o_phv_ready |=> i_phv_valid;
  endproperty

  property p_no_fire_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_offset_full |-> !phv_fire;
  endproperty

  property p_no_fire_in_hold;
    @(posedge i_clk) disable iff (!i_rst_n) i_rb_hold |-> !phv_fire;
  endproperty

  property p_head_take_needs_head;
    @(posedge i_clk) disable iff (!i_rst_n) i_head_take |-> stage_valid_r[HEAD_STAGE];
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_phv_stable :
  assume property (p_phv_stable);
  a_no_fire_when_full :
  assert property (p_no_fire_when_full);
  a_no_fire_in_hold :
  assert property (p_no_fire_in_hold);
  a_head_take_needs_head :
  assert property (p_head_take_needs_head);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
