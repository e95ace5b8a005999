// Match-action PHV output buffer

module gdp_ma_out
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV after the action
    input logic                 i_valid,
    input logic     [PHV_W-1:0] i_phv,
    input ma_meta_t             i_meta,

    // Pipeline control
    output logic o_advance,
    output logic o_busy,

    // PHV port
    output logic                     o_phv_valid,
    input  logic                     i_phv_ready,
    output logic [        PHV_W-1:0] o_phv_data,
    output logic [NUM_INSTANCES-1:0] o_phv_bitmap,
    output logic [   PROG_IDX_W-1:0] o_phv_prog,
    output logic [     OFFSET_W-1:0] o_phv_offset,
    output logic [       CSUM_W-1:0] o_phv_l4_csum,
    output logic [       CSUM_W-1:0] o_phv_l4_sum,
    output logic                     o_phv_error
);

  // Occupancy. The head entry drives the port and the tail entry holds a second PHV.
  logic                 head_valid_r;
  logic                 head_valid_nxt;
  logic                 tail_valid_r;
  logic                 tail_valid_nxt;

  // Moves
  logic                 push;
  logic                 take;
  logic                 head_load;
  logic                 tail_load;

  // Entries
  logic                 head_clk;
  logic                 tail_clk;
  logic     [PHV_W-1:0] head_phv_r;
  ma_meta_t             head_meta_r;
  logic     [PHV_W-1:0] tail_phv_r;
  ma_meta_t             tail_meta_r;

  // Stall in every cycle that begins with both entries taken, even when the head leaves in it,
  // to keep i_phv_ready out of the pipeline's enable
  assign o_advance = ~tail_valid_r;
  assign push = i_valid & o_advance;
  assign take = o_phv_valid & i_phv_ready;

  // Step the occupancy
  assign head_load = (push & (~head_valid_r | take)) | (take & tail_valid_r);
  assign tail_load = push & head_valid_r & ~take;
  assign head_valid_nxt = head_load | (head_valid_r & ~take);
  assign tail_valid_nxt = tail_load | (tail_valid_r & ~take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      tail_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      tail_valid_r <= tail_valid_nxt;
    end
  end

  // Load the head from the tail when it holds a PHV, else from the input
  gdp_clock_gate u_head_gate (
      .i_clk        (i_clk),
      .i_enable     (head_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (head_clk)
  );

  always_ff @(posedge head_clk) begin
    if (tail_valid_r) begin
      head_phv_r  <= tail_phv_r;
      head_meta_r <= tail_meta_r;
    end else begin
      head_phv_r  <= i_phv;
      head_meta_r <= i_meta;
    end
  end

  // Load the tail
  gdp_clock_gate u_tail_gate (
      .i_clk        (i_clk),
      .i_enable     (tail_load),
      .i_test_enable(i_test_enable),
      .o_gclk       (tail_clk)
  );

  always_ff @(posedge tail_clk) begin
    tail_phv_r  <= i_phv;
    tail_meta_r <= i_meta;
  end

  // Drive the PHV port from the head
  assign o_phv_valid   = head_valid_r & i_rst_n;
  assign o_phv_data    = head_phv_r;
  assign o_phv_bitmap  = head_meta_r.bitmap;
  assign o_phv_prog    = head_meta_r.prog;
  assign o_phv_offset  = head_meta_r.offset;
  assign o_phv_l4_csum = head_meta_r.l4_csum;
  assign o_phv_l4_sum  = head_meta_r.l4_sum;
  // Hold the error flag low without a PHV, because the entries have no reset
  assign o_phv_error   = head_meta_r.error & head_valid_r;

  assign o_busy = head_valid_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned OUT_W = PHV_W + $bits(ma_meta_t);

  logic [OUT_W-1:0] out_word;

  assign out_word = {
    o_phv_data, o_phv_bitmap, o_phv_prog, o_phv_offset, o_phv_l4_csum, o_phv_l4_sum, o_phv_error
  };

  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid && !i_phv_ready |=> o_phv_valid;
  endproperty

  // verilog_format: off
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid && !i_phv_ready |=> $stable(out_word);
  endproperty

  property p_input_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_advance |=> i_valid;
  endproperty

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_phv_ready});
  endproperty
  // verilog_format: on

  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> !tail_valid_r;
  endproperty

  property p_tail_behind_head;
    @(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> head_valid_r;
  endproperty

  property p_stall_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> !o_advance;
  endproperty

  property p_busy_with_valid;
    @(posedge i_clk) disable iff (!i_rst_n) o_busy == o_phv_valid;
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_valid_held :
  assert property (p_valid_held);
  a_out_stable :
  assert property (p_out_stable);
  a_input_held :
  assume property (p_input_held);
  a_control_known :
  assume property (p_control_known);
  a_no_push_when_full :
  assert property (p_no_push_when_full);
  a_tail_behind_head :
  assert property (p_tail_behind_head);
  a_stall_when_full :
  assert property (p_stall_when_full);
  a_busy_with_valid :
  assert property (p_busy_with_valid);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
