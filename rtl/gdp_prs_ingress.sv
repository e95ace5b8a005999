// Parser ingress

module gdp_prs_ingress
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Packet input
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    BEAT_W-1:0] i_s_tdata,
    input  logic [BEAT_BYTES-1:0] i_s_tkeep,
    input  logic                  i_s_tlast,
    input  logic                  i_s_tuser,

    // Packet output
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [BEAT_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic                  o_m_tuser,

    // Register file
    input logic                    i_enable,
    input start_t                  i_start,
    input logic   [PROG_IDX_W-1:0] i_default_prog,
    input logic   [PROG_IDX_W-1:0] i_error_prog,

    // Pipeline control
    input  logic                  i_advance,
    input  logic [NUM_STAGES-1:0] i_stage_busy,
    input  logic                  i_extract_busy,
    input  logic                  i_csum_busy,
    output logic [   PHASE_W-1:0] o_phase,

    // Hand-off to stage 1
    output logic   [WIN_W-1:0] o_win,
    output logic               o_win_valid,
    output parse_t             o_init,

    // Status and events
    output logic o_idle,
    output logic o_old_gen,
    output logic o_pkt_in
);

  // Keep the skid at two entries. A deeper skid accepts beats that the capture cannot take yet,
  // so a packet could complete its window on the input earlier than its turn allows.
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_ADDR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_LEVEL_W = $clog2(SKID_DEPTH + 1);
  localparam logic [SKID_ADDR_W-1:0] SKID_LAST = SKID_ADDR_W'(SKID_DEPTH - 1);
  localparam logic [SKID_LEVEL_W-1:0] SKID_FULL = SKID_LEVEL_W'(SKID_DEPTH);

  // Lane groups counted on the way into the skid
  localparam int unsigned GROUP_LANES = 8;
  localparam int unsigned NUM_GROUPS = BEAT_BYTES / GROUP_LANES;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LANES + 1);

  // Beats of the current packet seen at the skid head, saturating past the window
  localparam int unsigned BEAT_COUNT_W = BEAT_IDX_W + 1;
  localparam logic [BEAT_COUNT_W-1:0] PAST_WINDOW = BEAT_COUNT_W'(WIN_BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_SLOT = BEAT_IDX_W'(WIN_BEATS - 1);
  localparam logic [COUNT_W-1:0] FULL_BEAT = COUNT_W'(BEAT_BYTES);

  // Window buffers, filled and handed off in turn
  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned BUFFER_IDX_W = $clog2(NUM_BUFFERS);

  // Stream beat as forwarded
  typedef struct packed {
    logic                  user;
    logic                  last;
    logic [BEAT_BYTES-1:0] keep;
    logic [BEAT_W-1:0]     data;
  } beat_t;

  // Skid entry, the beat with its lane group counts
  typedef struct packed {
    logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
    beat_t                                    beat;
  } skid_entry_t;

  // Length and flags of one buffered window
  typedef struct packed {
    logic [PKT_LEN_W-1:0] pkt_len;
    logic                 longer;
    logic                 upstream;
  } window_info_t;

  // Initial state kept for an X turn
  typedef struct packed {
    start_t                start;
    logic [PKT_LEN_W-1:0]  pkt_len;
    logic                  longer;
    logic                  upstream;
    logic [PROG_IDX_W-1:0] prog;
    logic [PROG_IDX_W-1:0] err_prog;
  } init_hold_t;

  // Input side
  logic                                                       s_ready_r;
  logic                                                       s_ready_nxt;
  logic                                                       s_ready;
  logic                                                       accept;
  logic                                                       in_pkt_r;
  logic                                                       in_pkt_nxt;
  skid_entry_t                                                skid_in;

  // Skid
  logic         [ SKID_ADDR_W-1:0]                            wr_ptr_r;
  logic         [ SKID_ADDR_W-1:0]                            rd_ptr_r;
  logic         [SKID_LEVEL_W-1:0]                            level_r;
  logic         [SKID_LEVEL_W-1:0]                            level_nxt;
  logic         [  SKID_DEPTH-1:0]                            skid_load;
  logic         [  SKID_DEPTH-1:0]                            skid_clk;
  skid_entry_t                                                skid_entries    [SKID_DEPTH];
  skid_entry_t                                                head;
  logic                                                       head_valid;

  // Skid head decode
  logic         [     COUNT_W-1:0]                            lane_count;
  logic         [     COUNT_W-1:0]                            head_bytes;
  logic         [  BEAT_BYTES-1:0]                            lane_keep;
  logic         [      BEAT_W-1:0]                            head_masked;
  logic                                                       head_contiguous;
  logic                                                       head_upstream;
  logic                                                       head_window;
  logic                                                       head_first;
  logic         [  BEAT_IDX_W-1:0]                            head_slot;
  logic         [BEAT_COUNT_W-1:0]                            beat_count_r;
  logic         [BEAT_COUNT_W-1:0]                            beat_count_nxt;

  // Pop
  logic                                                       out_free;
  logic                                                       capture_free;
  logic                                                       pop;
  logic                                                       pop_window;
  logic                                                       window_done;

  // Packet output register
  logic                                                       m_valid_r;
  logic                                                       m_valid_nxt;
  logic                                                       m_clk;
  beat_t                                                      m_beat_r;

  // Capture
  logic         [ NUM_BUFFERS-1:0]                            full_r;
  logic         [ NUM_BUFFERS-1:0]                            full_nxt;
  logic         [BUFFER_IDX_W-1:0]                            fill_sel_r;
  logic         [BUFFER_IDX_W-1:0]                            fill_sel_nxt;
  logic         [BUFFER_IDX_W-1:0]                            send_sel_r;
  logic         [BUFFER_IDX_W-1:0]                            send_sel_nxt;
  logic                                                       both_full;
  window_info_t [ NUM_BUFFERS-1:0]                            info_r;
  window_info_t [ NUM_BUFFERS-1:0]                            info_nxt;
  logic         [ NUM_BUFFERS-1:0][WIN_BEATS-1:0]             slot_load;
  logic         [ NUM_BUFFERS-1:0][WIN_BEATS-1:0]             slot_clk;
  logic         [ NUM_BUFFERS-1:0][WIN_BEATS-1:0][BEAT_W-1:0] buffers;

  // Turns and hand-off
  logic                                                       active;
  logic         [     PHASE_W-1:0]                            phase;
  logic         [     PHASE_W-1:0]                            phase_r;
  logic         [     PHASE_W-1:0]                            phase_nxt;
  logic                                                       turn;
  logic                                                       win_valid;
  logic                                                       handoff;
  logic                                                       handoff_x;
  logic                                                       handoff_y;
  logic                                                       pending_x_r;
  logic                                                       pending_x_nxt;
  init_hold_t                                                 hold_r;
  init_hold_t                                                 hold_in;

  // Accept a beat while the skid has room, and a first beat only while enabled
  assign s_ready = s_ready_r & i_rst_n;
  assign accept = i_s_tvalid & s_ready;

  // Track packets at the input
  assign in_pkt_nxt = accept ? ~i_s_tlast : in_pkt_r;

  // Count the kept lanes of each group before the skid, so that the pop cycle only adds the
  // eight counts ahead of the lane mask.
  always_comb begin
    skid_in.beat.data = i_s_tdata;
    skid_in.beat.keep = i_s_tkeep;
    skid_in.beat.last = i_s_tlast;
    skid_in.beat.user = i_s_tuser;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      skid_in.group_count[group] = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        skid_in.group_count[group] += GROUP_COUNT_W'(i_s_tkeep[GROUP_LANES*group+lane]);
      end
    end
  end

  // Write the skid entry through its own clock gate
  for (genvar index = 0; index < SKID_DEPTH; index++) begin : g_skid
    skid_entry_t entry_r;

    assign skid_load[index] = accept & (wr_ptr_r == SKID_ADDR_W'(index));

    gdp_clock_gate u_skid_gate (
        .i_clk        (i_clk),
        .i_enable     (skid_load[index]),
        .i_test_enable(i_test_enable),
        .o_gclk       (skid_clk[index])
    );

    always_ff @(posedge skid_clk[index]) begin
      entry_r <= skid_in;
    end

    assign skid_entries[index] = entry_r;
  end

  assign head = skid_entries[rd_ptr_r];
  assign head_valid = (level_r != '0);

  // Place the head beat in the window
  assign head_window = (beat_count_r != PAST_WINDOW);
  assign head_first = (beat_count_r == '0);
  assign head_slot = beat_count_r[BEAT_IDX_W-1:0];

  // Count the last beat's bytes, one when no tkeep bit is set
  always_comb begin
    lane_count = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      lane_count += COUNT_W'(head.group_count[group]);
    end
    if (!head.beat.last) begin
      head_bytes = FULL_BEAT;
    end else if (lane_count == '0) begin
      head_bytes = COUNT_W'(1);
    end else begin
      head_bytes = lane_count;
    end
  end

  // Keep lanes 0 to n - 1 of a last beat whatever its tkeep pattern
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      lane_keep[lane] = ~head.beat.last | (lane == 0) | (lane_count > COUNT_W'(lane));
      head_masked[8*lane+:8] = head.beat.data[8*lane+:8] & {8{lane_keep[lane]}};
    end
  end

  // Check the window beat's tkeep and tuser
  assign head_contiguous = head.beat.keep[0] & (((head.beat.keep >> 1) & ~head.beat.keep) == '0);
  assign head_upstream = head.beat.last ? (head.beat.user | ~head_contiguous) : ~&head.beat.keep;

  // Pop when the output register is free and a window beat has room in the capture.
  // With both buffers full, the fill buffer is the older one, and its hand-off frees it for the
  // next packet's first beat in the same cycle.
  assign out_free = ~m_valid_r | i_m_tready;
  assign both_full = &full_r;
  assign capture_free = ~head_window | ~both_full | handoff;
  assign pop = head_valid & out_free & capture_free;
  assign pop_window = pop & head_window;
  assign window_done = pop_window & (head.beat.last | (head_slot == LAST_SLOT));

  // Step the skid and the ready
  always_comb begin
    level_nxt   = level_r + SKID_LEVEL_W'(accept) - SKID_LEVEL_W'(pop);
    s_ready_nxt = (level_nxt != SKID_FULL) & (i_enable | in_pkt_nxt);
  end

  // Count the beats of the packet at the head
  always_comb begin
    beat_count_nxt = beat_count_r;
    if (pop) begin
      if (head.beat.last) begin
        beat_count_nxt = '0;
      end else if (head_window) begin
        beat_count_nxt = beat_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_ready_r    <= 1'b0;
      in_pkt_r     <= 1'b0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      level_r      <= '0;
      beat_count_r <= '0;
    end else begin
      s_ready_r    <= s_ready_nxt;
      in_pkt_r     <= in_pkt_nxt;
      level_r      <= level_nxt;
      beat_count_r <= beat_count_nxt;
      if (accept) begin
        wr_ptr_r <= (wr_ptr_r == SKID_LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == SKID_LAST) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  // Load the packet output register
  assign m_valid_nxt = pop | (m_valid_r & ~i_m_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else begin
      m_valid_r <= m_valid_nxt;
    end
  end

  gdp_clock_gate u_out_gate (
      .i_clk        (i_clk),
      .i_enable     (pop),
      .i_test_enable(i_test_enable),
      .o_gclk       (m_clk)
  );

  always_ff @(posedge m_clk) begin
    m_beat_r <= head.beat;
  end

  assign o_m_tvalid = m_valid_r & i_rst_n;
  assign o_m_tdata  = m_beat_r.data;
  assign o_m_tkeep  = m_beat_r.keep;
  // Hold tlast and tuser low without a beat, because the beat register has no reset
  assign o_m_tlast  = m_beat_r.last & m_valid_r;
  assign o_m_tuser  = m_beat_r.user & m_valid_r;

  // Capture the window into the fill buffer, clearing the later slots with the first beat
  for (genvar buffer = 0; buffer < NUM_BUFFERS; buffer++) begin : g_buffer
    logic fill_here;

    assign fill_here = pop_window & (fill_sel_r == BUFFER_IDX_W'(buffer));

    for (genvar slot = 0; slot < WIN_BEATS; slot++) begin : g_slot
      logic [BEAT_W-1:0] slot_r;

      assign slot_load[buffer][slot] = fill_here & (head_first | (head_slot == BEAT_IDX_W'(slot)));

      gdp_clock_gate u_slot_gate (
          .i_clk        (i_clk),
          .i_enable     (slot_load[buffer][slot]),
          .i_test_enable(i_test_enable),
          .o_gclk       (slot_clk[buffer][slot])
      );

      always_ff @(posedge slot_clk[buffer][slot]) begin
        slot_r <= (head_slot == BEAT_IDX_W'(slot)) ? head_masked : '0;
      end

      assign buffers[buffer][slot] = slot_r;
    end
  end

  // Mark the fill buffer full and free the handed-off one
  always_comb begin
    full_nxt = full_r;
    info_nxt = info_r;
    if (handoff) begin
      full_nxt[send_sel_r] = 1'b0;
    end
    if (window_done) begin
      full_nxt[fill_sel_r] = 1'b1;
      info_nxt[fill_sel_r].pkt_len = PKT_LEN_W'({head_slot, LANE_W'(0)}) + PKT_LEN_W'(head_bytes);
      info_nxt[fill_sel_r].longer = ~head.beat.last;
    end
    if (pop_window) begin
      info_nxt[fill_sel_r].upstream = (info_r[fill_sel_r].upstream & ~head_first) | head_upstream;
    end
  end

  // Step the fill and send buffers
  assign fill_sel_nxt = fill_sel_r + BUFFER_IDX_W'(window_done);
  assign send_sel_nxt = send_sel_r + BUFFER_IDX_W'(handoff);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r     <= '0;
      fill_sel_r <= '0;
      send_sel_r <= '0;
      info_r     <= '0;
    end else begin
      full_r     <= full_nxt;
      fill_sel_r <= fill_sel_nxt;
      send_sel_r <= send_sel_nxt;
      info_r     <= info_nxt;
    end
  end

  // Run the phase while a packet is in the pipeline, otherwise read the X window phase
  assign active = pending_x_r | (|i_stage_busy) | i_extract_busy | i_csum_busy;
  assign phase  = active ? phase_r : PH_X_WINDOW;

  always_comb begin
    phase_nxt = phase_r;
    if (!active) begin
      phase_nxt = PH_X_STATE;
    end else if (i_advance) begin
      phase_nxt = phase_r + 1'b1;
    end
  end

  // Hand off a complete window in its turn
  assign turn = (phase == PH_X_WINDOW) | (phase == PH_Y_HANDOFF);
  assign win_valid = full_r[send_sel_r] & turn;
  assign handoff = win_valid & i_advance;
  assign handoff_x = handoff & (phase == PH_X_WINDOW);
  assign handoff_y = win_valid & (phase == PH_Y_HANDOFF);

  // Sample START and PROGS with the send buffer's results
  always_comb begin
    hold_in.start    = i_start;
    hold_in.pkt_len  = info_r[send_sel_r].pkt_len;
    hold_in.longer   = info_r[send_sel_r].longer;
    hold_in.upstream = info_r[send_sel_r].upstream;
    hold_in.prog     = i_default_prog;
    hold_in.err_prog = i_error_prog;
  end

  // Keep the X state until phase 3
  assign pending_x_nxt = handoff_x | (pending_x_r & ~i_advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PH_X_STATE;
      pending_x_r <= 1'b0;
    end else begin
      phase_r     <= phase_nxt;
      pending_x_r <= pending_x_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff_x) begin
      hold_r <= hold_in;
    end
  end

  // Drive the initial state, held for X in phase 3 and live for Y in phase 0
  always_comb begin
    init_hold_t source;
    source = pending_x_r ? hold_r : hold_in;
    o_init = '0;
    if (pending_x_r | handoff_y) begin
      o_init.valid          = 1'b1;
      o_init.gen            = source.start.gen;
      o_init.state          = source.start.state;
      o_init.off            = source.start.off;
      o_init.pkt_len        = source.pkt_len;
      o_init.longer         = source.longer;
      o_init.cause.upstream = source.upstream;
      o_init.prog           = source.prog;
      o_init.err_prog       = source.err_prog;
    end
  end

  assign o_s_tready = s_ready;
  assign o_phase = phase;
  assign o_win = buffers[send_sel_r];
  assign o_win_valid = win_valid;
  assign o_old_gen = pending_x_r & (hold_r.start.gen != i_start.gen);
  assign o_pkt_in = accept & ~in_pkt_r;
  assign o_idle = (level_r == '0) & ~m_valid_r & ~(|full_r) & ~pending_x_r & ~in_pkt_r;

  // Assertions
`ifndef SYNTHESIS
  logic [$bits(beat_t)-1:0] in_word;
  logic [$bits(beat_t)-1:0] out_word;

  assign in_word  = {i_s_tuser, i_s_tlast, i_s_tkeep, i_s_tdata};
  assign out_word = {o_m_tuser, o_m_tlast, o_m_tkeep, o_m_tdata};

  property p_in_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !o_s_tready |=> i_s_tvalid;
  endproperty

  property p_in_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_tvalid && !o_s_tready |=> $stable(
        in_word
    );
  endproperty

  property p_out_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !i_m_tready |=> o_m_tvalid;
  endproperty

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid && !i_m_tready |=> $stable(
        out_word
    );
  endproperty

  property p_skid_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> level_r != SKID_FULL;
  endproperty

  property p_skid_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> level_r != '0;
  endproperty

  property p_fill_full_both;
    @(posedge i_clk) disable iff (!i_rst_n) full_r[fill_sel_r] |-> both_full;
  endproperty

  property p_send_oldest;
    @(posedge i_clk) disable iff (!i_rst_n) (|full_r) |-> full_r[send_sel_r];
  endproperty

  property p_capture_no_overwrite;
    @(posedge i_clk) disable iff (!i_rst_n)
      pop_window |-> !full_r[fill_sel_r] || (handoff && (send_sel_r == fill_sel_r));
  endproperty

  property p_handoff_phase;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_win_valid |-> (o_phase == PH_X_WINDOW) || (o_phase == PH_Y_HANDOFF);
  endproperty

  property p_pending_x_phase;
    @(posedge i_clk) disable iff (!i_rst_n) pending_x_r |-> o_phase == PH_X_STATE;
  endproperty

  property p_init_phase;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_init.valid |-> (o_phase == PH_X_STATE) || (o_win_valid && (o_phase == PH_Y_HANDOFF));
  endproperty

  property p_first_beat_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) o_pkt_in |-> $past(
        i_enable
    );
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_in_valid_held :
  assume property (p_in_valid_held);
  a_in_stable :
  assume property (p_in_stable);
  a_out_valid_held :
  assert property (p_out_valid_held);
  a_out_stable :
  assert property (p_out_stable);
  a_skid_no_overflow :
  assert property (p_skid_no_overflow);
  a_skid_no_underflow :
  assert property (p_skid_no_underflow);
  a_fill_full_both :
  assert property (p_fill_full_both);
  a_send_oldest :
  assert property (p_send_oldest);
  a_capture_no_overwrite :
  assert property (p_capture_no_overwrite);
  a_handoff_phase :
  assert property (p_handoff_phase);
  a_pending_x_phase :
  assert property (p_pending_x_phase);
  a_init_phase :
  assert property (p_init_phase);
  a_first_beat_enabled :
  assert property (p_first_beat_enabled);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
