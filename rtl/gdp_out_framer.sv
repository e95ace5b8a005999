// Output framer

module gdp_out_framer
  import gdp_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_test_enable,
    input logic [MAX_LEN_W-1:0] i_max_len,

    // Beats from the merger
    input  logic      i_beat_valid,
    input  out_beat_t i_beat,
    output logic      o_beat_ready,

    // Output stream
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [BEAT_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic                  o_m_tuser,

    // Counter events
    output frame_event_t o_event,
    output logic         o_idle
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam logic [FILL_W-1:0] FULL = FILL_W'(DEPTH);
  localparam logic [MAX_LEN_W-1:0] BEAT_LEN = MAX_LEN_W'(BEAT_BYTES);

  // Causes known from the PHV, kept when a packet is cut
  localparam err_t PHV_CAUSES = '{
      hdr_over: 1'b1,
      udp_zero: 1'b1,
      len_wrap: 1'b1,
      no_prog: 1'b1,
      default: 1'b0
  };

  // Buffer entry beside its data
  typedef struct packed {
    err_t               err;
    logic               drop;
    logic               last;
    logic [COUNT_W-1:0] count;
  } entry_t;

  // Packet state
  logic                   first_r;
  logic                   first_nxt;
  logic                   discard_r;
  logic                   discard_nxt;
  logic   [MAX_LEN_W-1:0] room_r;
  logic   [MAX_LEN_W-1:0] room_nxt;
  logic   [MAX_LEN_W-1:0] room;
  logic                   cut;
  logic                   beat_fire;
  entry_t                 entry_in;

  // Output buffer
  logic   [   FILL_W-1:0] fill_r;
  logic   [   FILL_W-1:0] fill_nxt;
  logic                   wr_ptr_r;
  logic                   rd_ptr_r;
  logic                   rd_ptr_nxt;
  logic                   push;
  logic                   pop;
  logic                   out_fire;
  logic                   drop_pop;
  logic                   head_drop_nxt;
  logic                   tvalid_r;
  logic                   tvalid_nxt;
  logic   [    DEPTH-1:0] entry_load;
  logic   [    DEPTH-1:0] entry_clk;
  entry_t                 entries       [DEPTH];
  logic   [   BEAT_W-1:0] entry_data    [DEPTH];
  entry_t                 head;

  // Take a beat whenever the buffer has room or the beat is to be dropped
  assign o_beat_ready = (fill_r != FULL) | discard_r;
  assign beat_fire = i_beat_valid & o_beat_ready;
  assign push = beat_fire & ~discard_r;

  // Sample MAX_LEN at the first beat, then count down the room left
  assign room = first_r ? i_max_len : room_r;

  // Cut a non-last beat that reaches MAX_LEN, because more bytes follow it.
  // Cut a last beat only when it passes MAX_LEN.
  assign cut = i_beat.last ? (MAX_LEN_W'(i_beat.count) > room) : (room <= BEAT_LEN);

  // Build the buffer entry
  always_comb begin
    entry_in.drop  = i_beat.last & (i_beat.count == '0);
    entry_in.last  = i_beat.last | cut;
    entry_in.count = cut ? room[COUNT_W-1:0] : i_beat.count;
    entry_in.err   = '0;
    if (cut) begin
      entry_in.err = i_beat.err & PHV_CAUSES;
      entry_in.err.trunc = 1'b1;
    end else if (i_beat.last) begin
      entry_in.err = i_beat.err;
      entry_in.err.trunc = 1'b0;
    end
  end

  // Track packet boundaries and the discard after a cut
  always_comb begin
    first_nxt = first_r;
    discard_nxt = discard_r;
    room_nxt = room_r;
    if (beat_fire) begin
      first_nxt = i_beat.last;
      if (discard_r) begin
        discard_nxt = ~i_beat.last;
      end else begin
        discard_nxt = cut & ~i_beat.last;
        room_nxt = room - BEAT_LEN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      discard_r <= 1'b0;
      room_r <= '0;
    end else begin
      first_r <= first_nxt;
      discard_r <= discard_nxt;
      room_r <= room_nxt;
    end
  end

  // Pop a sent beat, or a drop entry as soon as it reaches the head. Empty
  // packets pass through the buffer so that a drop event never meets a tlast
  // handshake, which would have to share err_pkt and err with it.
  assign head = entries[rd_ptr_r];
  assign out_fire = tvalid_r & i_m_tready;
  assign drop_pop = (fill_r != '0) & head.drop;
  assign pop = out_fire | drop_pop;

  // Update the buffer pointers
  always_comb begin
    fill_nxt   = fill_r + FILL_W'(push) - FILL_W'(pop);
    rd_ptr_nxt = rd_ptr_r ^ pop;

    // Look ahead at the next head, which is the incoming beat when the buffer drains
    if (fill_r == FILL_W'(pop)) begin
      head_drop_nxt = entry_in.drop;
    end else begin
      head_drop_nxt = entries[rd_ptr_nxt].drop;
    end
    tvalid_nxt = (fill_nxt != '0) & ~head_drop_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r   <= '0;
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      tvalid_r <= 1'b0;
    end else begin
      fill_r   <= fill_nxt;
      wr_ptr_r <= wr_ptr_r ^ push;
      rd_ptr_r <= rd_ptr_nxt;
      tvalid_r <= tvalid_nxt;
    end
  end

  // Write the buffer entry through its own clock gate
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    entry_t              entry_r;
    logic   [BEAT_W-1:0] data_r;

    assign entry_load[index] = push & (wr_ptr_r == 1'(index));

    gdp_clock_gate u_entry_gate (
        .i_clk        (i_clk),
        .i_enable     (entry_load[index]),
        .i_test_enable(i_test_enable),
        .o_gclk       (entry_clk[index])
    );

    always_ff @(posedge entry_clk[index]) begin
      entry_r <= entry_in;
      data_r  <= i_beat.data;
    end

    assign entries[index]    = entry_r;
    assign entry_data[index] = data_r;
  end

  // Drive the output stream from the head entry
  // The buffer entries have no reset, so tlast and tuser are held low without a beat to keep
  // them known from the first cycle after reset.
  assign o_m_tvalid = tvalid_r & i_rst_n;
  assign o_m_tdata  = entry_data[rd_ptr_r];
  assign o_m_tlast  = head.last & tvalid_r;
  assign o_m_tuser  = |head.err & tvalid_r;

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      o_m_tkeep[lane] = COUNT_W'(lane) < head.count;
    end
  end

  // Raise the events. A drop entry never shows tvalid, so the two cases never meet.
  always_comb begin
    o_event = '0;
    if (out_fire & head.last) begin
      o_event.pkt_out = 1'b1;
      o_event.trunc = head.err.trunc;
      o_event.err_pkt = |head.err;
      o_event.err = head.err;
    end
    if (drop_pop) begin
      o_event.drop = 1'b1;
      o_event.err_pkt = |head.err;
      o_event.err = head.err;
    end
  end

  assign o_idle = (fill_r == '0) & first_r;

  // Assertions
`ifndef SYNTHESIS
  err_t                           phv_err_r;
  logic [BEAT_W+BEAT_BYTES+2-1:0] out_word;

  assign out_word = {o_m_tdata, o_m_tkeep, o_m_tlast, o_m_tuser};

  // Keep the first beat's PHV causes for the stability check
  always_ff @(posedge i_clk) begin
    if (beat_fire && first_r) begin
      phv_err_r <= i_beat.err & PHV_CAUSES;
    end
  end

  property p_tvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !i_m_tready |=> o_m_tvalid;
  endproperty

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !i_m_tready |=> $stable(
        out_word
    );
  endproperty

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> fill_r != FULL;
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> fill_r != '0;
  endproperty

  property p_fill_range;
    @(posedge i_clk) disable iff (!i_rst_n) fill_r <= FULL;
  endproperty

  property p_tvalid_matches_head;
    @(posedge i_clk) disable iff (!i_rst_n) tvalid_r == ((fill_r != '0) && !head.drop);
  endproperty

  property p_tkeep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_m_tvalid |-> o_m_tkeep[0] && ((o_m_tkeep & (o_m_tkeep + 1'b1)) == '0);
  endproperty

  property p_tkeep_full_before_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !o_m_tlast |-> &o_m_tkeep;
  endproperty

  property p_tuser_on_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && o_m_tuser |-> o_m_tlast;
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> i_beat.count <= COUNT_W'(BEAT_BYTES);
  endproperty

  property p_full_before_last;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !i_beat.last |-> i_beat.count == COUNT_W'(BEAT_BYTES);
  endproperty

  property p_empty_packet_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && (i_beat.count == '0) |-> first_r;
  endproperty

  property p_max_len_min;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_fire && first_r |-> i_max_len >= MAX_LEN_W'(MAX_LEN_MIN);
  endproperty

  property p_phv_causes_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_fire && !first_r |-> (i_beat.err & PHV_CAUSES) == phv_err_r;
  endproperty

  a_tvalid_held :
  assert property (p_tvalid_held);
  a_out_stable :
  assert property (p_out_stable);
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_fill_range :
  assert property (p_fill_range);
  a_tvalid_matches_head :
  assert property (p_tvalid_matches_head);
  a_tkeep_contiguous :
  assert property (p_tkeep_contiguous);
  a_tkeep_full_before_last :
  assert property (p_tkeep_full_before_last);
  a_tuser_on_last :
  assert property (p_tuser_on_last);
  a_count_range :
  assert property (p_count_range);
  a_full_before_last :
  assert property (p_full_before_last);
  a_empty_packet_alone :
  assert property (p_empty_packet_alone);
  a_max_len_min :
  assert property (p_max_len_min);
  a_phv_causes_stable :
  assert property (p_phv_causes_stable);
`endif

endmodule
