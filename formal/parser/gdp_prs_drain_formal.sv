// Parser generation drain proof harness

module gdp_prs_drain_formal
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Packet input and output
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                  i_s_tlast,
    input logic                  i_s_tuser,
    input logic                  i_m_tready,

    // APB4
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [           2:0] i_pprot,

    // Free stand-ins for the TCAM, extraction, checksum and output buffer
    input logic                        i_advance,
    input logic                        i_extract_busy,
    input logic                        i_csum_busy,
    input logic                        i_out_busy,
    input logic       [NUM_STAGES-1:0] i_hit,
    input action_t    [NUM_STAGES-1:0] i_action,
    input entry_t                      i_read_entry,
    input prs_event_t                  i_phv_event
);

  localparam logic [APB_ADDR_W-3:0] REG_STATUS = 10'h002;

  logic                                started_r = 1'b0;
  logic                                status_read_r;
  logic                                old_r;
  logic                                gen_r;
  logic                                switched_r;

  // Register file
  logic   [ APB_DATA_W-1:0]            prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                enable;
  start_t                              start;
  logic   [ PROG_IDX_W-1:0]            default_prog;
  logic   [ PROG_IDX_W-1:0]            error_prog;
  logic                                commit;
  logic   [ENTRY_IDX_W-1:0]            commit_idx;
  entry_t                              commit_entry;
  logic   [ENTRY_IDX_W-1:0]            read_idx;

  // Ingress
  logic                                s_tready;
  logic                                m_tvalid;
  logic   [     BEAT_W-1:0]            m_tdata;
  logic   [ BEAT_BYTES-1:0]            m_tkeep;
  logic                                m_tlast;
  logic                                m_tuser;
  logic   [    PHASE_W-1:0]            phase;
  logic                                ingress_idle;
  logic                                ingress_old_gen;
  logic                                pkt_in;

  // Stage chain
  logic   [   NUM_STAGES:0][WIN_W-1:0] win_x;
  logic   [   NUM_STAGES:0][WIN_W-1:0] win_y;
  logic   [   NUM_STAGES:0]            win_x_valid;
  logic   [   NUM_STAGES:0]            win_y_valid;
  parse_t [   NUM_STAGES:0]            chain;
  parse_t [ NUM_STAGES-1:0]            state_x;
  key_t   [ NUM_STAGES-1:0]            key;
  logic   [ NUM_STAGES-1:0]            stage_busy;
  logic   [ NUM_STAGES-1:0]            stage_old_gen;

  // Shadow tags
  logic                                gen;
  logic                                pend_valid;
  logic                                pend_gen;
  logic   [ NUM_STAGES-1:0]            x_valid;
  logic   [ NUM_STAGES-1:0]            x_gen;
  logic   [ NUM_STAGES-1:0]            y_valid;
  logic   [ NUM_STAGES-1:0]            y_gen;
  logic                                old;
  logic                                current;
  logic                                drain;

  gdp_prs_apb_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_enable         (enable),
      .o_start          (start),
      .o_default_prog   (default_prog),
      .o_error_prog     (error_prog),
      .o_commit         (commit),
      .o_commit_idx     (commit_idx),
      .o_commit_entry   (commit_entry),
      .o_read_idx       (read_idx),
      .i_read_entry     (i_read_entry),
      .i_ingress_idle   (ingress_idle),
      .i_stage_busy     (stage_busy),
      .i_extract_busy   (i_extract_busy),
      .i_csum_busy      (i_csum_busy),
      .i_out_busy       (i_out_busy),
      .i_ingress_old_gen(ingress_old_gen),
      .i_old_gen        (stage_old_gen),
      .i_pkt_in         (pkt_in),
      .i_phv_event      (i_phv_event)
  );

  gdp_prs_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_enable (i_test_enable),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_tuser     (i_s_tuser),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tkeep     (m_tkeep),
      .o_m_tlast     (m_tlast),
      .o_m_tuser     (m_tuser),
      .i_enable      (enable),
      .i_start       (start),
      .i_default_prog(default_prog),
      .i_error_prog  (error_prog),
      .i_advance     (i_advance),
      .i_stage_busy  (stage_busy),
      .i_extract_busy(i_extract_busy),
      .i_csum_busy   (i_csum_busy),
      .o_phase       (phase),
      .o_win         (win_x[0]),
      .o_win_valid   (win_x_valid[0]),
      .o_init        (chain[0]),
      .o_idle        (ingress_idle),
      .o_old_gen     (ingress_old_gen),
      .o_pkt_in      (pkt_in)
  );

  assign win_y[0]       = win_x[0];
  assign win_y_valid[0] = win_x_valid[0];

  // Wire the stages as in the top, with the TCAM answers free
  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    gdp_prs_stage u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_test_enable(i_test_enable),
        .i_advance    (i_advance),
        .i_phase      (phase),
        .i_start_gen  (start.gen),
        .i_win_x      (win_x[stage]),
        .i_win_y      (win_y[stage]),
        .i_win_x_valid(win_x_valid[stage]),
        .i_win_y_valid(win_y_valid[stage]),
        .i_in         (chain[stage]),
        .o_win_x      (win_x[stage+1]),
        .o_win_y      (win_y[stage+1]),
        .o_win_x_valid(win_x_valid[stage+1]),
        .o_win_y_valid(win_y_valid[stage+1]),
        .o_out        (chain[stage+1]),
        .o_state_x    (state_x[stage]),
        .o_key        (key[stage]),
        .i_hit        (i_hit[stage]),
        .i_action     (i_action[stage]),
        .o_busy       (stage_busy[stage]),
        .o_old_gen    (stage_old_gen[stage])
    );
  end

  gdp_prs_drain_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pready    (pready),
      .i_phase     (phase),
      .i_advance   (i_advance),
      .i_win_valid (win_x_valid[0]),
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

  assign drain = u_regs.drain;

  always_ff @(posedge i_clk) begin
    started_r     <= 1'b1;
    status_read_r <= i_rst_n & i_psel & ~i_penable & (i_paddr[APB_ADDR_W-1:2] == REG_STATUS);
    old_r         <= old;
    gen_r         <= gen;
  end

  // Note a DRAIN that began under traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
    end else if (old && current) begin
      switched_r <= 1'b1;
    end
  end

  // Start in reset with scan off
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
  end

  // Check DRAIN in every cycle and in a STATUS read
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_drain_set : assert (!old || drain);
      a_drain_clear : assert (old || !drain);
      a_status_read : assert (!status_read_r || prdata[1] == old_r);
    end
  end

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_gen : assert (start.gen == gen);
      a_pend_valid : assert (u_ingress.pending_x_r == pend_valid);
      a_pend_gen : assert (!pend_valid || u_ingress.hold_r.start.gen == pend_gen);
      a_pend_phase : assert (!pend_valid || phase == PH_X_STATE);
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_lemma
    always_ff @(posedge i_clk) begin
      if (started_r && i_rst_n) begin
        a_x_valid : assert (g_stage[stage].u_stage.valid_x_r == x_valid[stage]);
        a_x_gen : assert (!x_valid[stage] || g_stage[stage].u_stage.state_x_r.gen == x_gen[stage]);
        a_y_valid : assert (g_stage[stage].u_stage.valid_y_r == y_valid[stage]);
        a_y_gen : assert (!y_valid[stage] || g_stage[stage].u_stage.state_y_r.gen == y_gen[stage]);
      end
    end
  end

  // Reach a START under traffic and DRAIN clearing as the last old packet leaves
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_drain_clears : cover (switched_r && old_r && !drain && gen == gen_r && current);
    end
  end

endmodule
