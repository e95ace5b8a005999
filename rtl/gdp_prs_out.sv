// Parser PHV output buffer

module gdp_prs_out
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV and checksum from extraction
    input logic                  i_phv_valid,
    input logic      [PHV_W-1:0] i_phv,
    input phv_info_t             i_info,
    input logic                  i_csum_valid,
    input csum_t                 i_csum,

    // PHV port
    output logic                     o_phv_valid,
    input  logic                     i_phv_ready,
    output logic [        PHV_W-1:0] o_phv_data,
    output logic [NUM_INSTANCES-1:0] o_phv_bitmap,
    output logic [   PROG_IDX_W-1:0] o_phv_prog,
    output logic [     OFFSET_W-1:0] o_phv_offset,
    output logic [       CSUM_W-1:0] o_phv_l4_csum,
    output logic [       CSUM_W-1:0] o_phv_l4_sum,
    output logic                     o_phv_error,
    output logic [   CAUSE_BITS-1:0] o_phv_cause,

    // Pipeline control and events
    output logic       o_advance,
    output prs_event_t o_event,
    output logic       o_busy
);

  localparam int unsigned DEPTH = 2;

  // Entry state
  logic      [DEPTH-1:0]            alloc_r;
  logic      [DEPTH-1:0]            alloc_nxt;
  logic      [DEPTH-1:0]            done_r;
  logic      [DEPTH-1:0]            done_nxt;
  logic                             wr_ptr_r;
  logic                             rd_ptr_r;
  logic                             rd_ptr_nxt;
  logic                             csum_ptr_r;
  logic                             valid_r;
  logic                             valid_nxt;

  // Requests
  logic                             full;
  logic                             advance;
  logic                             alloc;
  logic                             complete;
  logic                             take;

  // Entry contents
  logic      [DEPTH-1:0]            entry_load;
  logic      [DEPTH-1:0]            entry_clk;
  logic      [DEPTH-1:0][PHV_W-1:0] entry_phv;
  phv_info_t [DEPTH-1:0]            info_r;
  csum_t     [DEPTH-1:0]            csum_r;

  // Head fields
  phv_info_t                        head_info;
  csum_t                            head_csum;
  cause_t                           head_cause;
  logic                             head_error;

  // Stall the pipeline when a PHV arrives and both entries are taken. The check ignores a
  // take in the same cycle to keep i_phv_ready out of the pipeline's enable.
  assign full     = &alloc_r;
  assign advance  = ~(i_phv_valid & full);
  assign alloc    = i_phv_valid & advance;
  assign complete = i_csum_valid & advance;
  assign take     = o_phv_valid & i_phv_ready;

  // Step the entry state
  always_comb begin
    alloc_nxt  = alloc_r;
    done_nxt   = done_r;
    rd_ptr_nxt = rd_ptr_r ^ take;
    if (take) begin
      alloc_nxt[rd_ptr_r] = 1'b0;
      done_nxt[rd_ptr_r]  = 1'b0;
    end
    if (alloc) begin
      alloc_nxt[wr_ptr_r] = 1'b1;
      done_nxt[wr_ptr_r]  = 1'b0;
    end
    if (complete) begin
      done_nxt[csum_ptr_r] = 1'b1;
    end
    valid_nxt = alloc_nxt[rd_ptr_nxt] & done_nxt[rd_ptr_nxt];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r    <= '0;
      done_r     <= '0;
      wr_ptr_r   <= 1'b0;
      rd_ptr_r   <= 1'b0;
      csum_ptr_r <= 1'b0;
      valid_r    <= 1'b0;
    end else begin
      alloc_r    <= alloc_nxt;
      done_r     <= done_nxt;
      wr_ptr_r   <= wr_ptr_r ^ alloc;
      rd_ptr_r   <= rd_ptr_nxt;
      csum_ptr_r <= csum_ptr_r ^ complete;
      valid_r    <= valid_nxt;
    end
  end

  // Write the entry's PHV through its own clock gate
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    logic [PHV_W-1:0] phv_r;

    assign entry_load[index] = alloc & (wr_ptr_r == 1'(index));

    gdp_clock_gate u_entry_gate (
        .i_clk        (i_clk),
        .i_enable     (entry_load[index]),
        .i_test_enable(i_test_enable),
        .o_gclk       (entry_clk[index])
    );

    always_ff @(posedge entry_clk[index]) begin
      phv_r <= i_phv;
    end

    assign entry_phv[index] = phv_r;
  end

  // Write the metadata and the checksum result
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (entry_load[index]) begin
        info_r[index] <= i_info;
      end
      if (complete && (csum_ptr_r == 1'(index))) begin
        csum_r[index] <= i_csum;
      end
    end
  end

  // Merge ODD into the causes and pick the program
  assign head_info = info_r[rd_ptr_r];
  assign head_csum = csum_r[rd_ptr_r];

  always_comb begin
    head_cause = head_info.cause;
    head_cause.odd = head_csum.odd;
    head_error = |head_cause;
  end

  // Drive the PHV port from the head entry
  assign o_phv_valid   = valid_r & i_rst_n;
  assign o_phv_data    = entry_phv[rd_ptr_r];
  assign o_phv_bitmap  = head_info.bitmap;
  assign o_phv_prog    = head_error ? head_info.err_prog : head_info.prog;
  assign o_phv_offset  = head_info.offset;
  assign o_phv_l4_csum = head_csum.l4_csum;
  assign o_phv_l4_sum  = head_csum.l4_sum;
  // Hold the error and cause low without a PHV, because the entries have no reset
  assign o_phv_error   = head_error & valid_r;
  assign o_phv_cause   = head_cause & {CAUSE_BITS{valid_r}};

  // Raise the events at the handshake
  always_comb begin
    o_event = '0;
    if (take) begin
      o_event.phv_out = 1'b1;
      o_event.err_pkt = head_error;
      o_event.cause   = head_cause;
    end
  end

  assign o_advance = advance;
  assign o_busy    = |alloc_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned OUT_W = PHV_W + NUM_INSTANCES + PROG_IDX_W + OFFSET_W + 2 * CSUM_W + 1 +
      CAUSE_BITS;

  logic [OUT_W-1:0] out_word;

  assign out_word = {
    o_phv_data,
    o_phv_bitmap,
    o_phv_prog,
    o_phv_offset,
    o_phv_l4_csum,
    o_phv_l4_sum,
    o_phv_error,
    o_phv_cause
  };

  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid && !i_phv_ready |=> o_phv_valid;
  endproperty

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid && !i_phv_ready |=> $stable(
        out_word
    );
  endproperty

  property p_no_alloc_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) alloc |-> !alloc_r[wr_ptr_r];
  endproperty

  property p_csum_completes_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_csum_valid |-> alloc_r[csum_ptr_r] && !done_r[csum_ptr_r];
  endproperty

  property p_csum_not_stalled;
    @(posedge i_clk) disable iff (!i_rst_n) i_csum_valid |-> advance;
  endproperty

  property p_valid_has_complete_head;
    @(posedge i_clk) disable iff (!i_rst_n) o_phv_valid |-> alloc_r[rd_ptr_r] && done_r[rd_ptr_r];
  endproperty

  property p_done_only_allocated;
    @(posedge i_clk) disable iff (!i_rst_n) (done_r & ~alloc_r) == '0;
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_valid_held :
  assert property (p_valid_held);
  a_out_stable :
  assert property (p_out_stable);
  a_no_alloc_when_full :
  assert property (p_no_alloc_when_full);
  a_csum_completes_pending :
  assert property (p_csum_completes_pending);
  a_csum_not_stalled :
  assert property (p_csum_not_stalled);
  a_valid_has_complete_head :
  assert property (p_valid_has_complete_head);
  a_done_only_allocated :
  assert property (p_done_only_allocated);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
