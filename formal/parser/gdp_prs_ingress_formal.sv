// Ingress packet path proof harness

module gdp_prs_ingress_formal
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
#(
    parameter int unsigned WAIT_BOUND = 5
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_test_enable,
    input logic                    i_s_tvalid,
    input logic   [    BEAT_W-1:0] i_s_tdata,
    input logic   [BEAT_BYTES-1:0] i_s_tkeep,
    input logic                    i_s_tlast,
    input logic                    i_s_tuser,
    input logic                    i_m_tready,
    input logic                    i_enable,
    input start_t                  i_start,
    input logic   [PROG_IDX_W-1:0] i_default_prog,
    input logic   [PROG_IDX_W-1:0] i_error_prog,
    input logic                    i_advance,
    input logic   [NUM_STAGES-1:0] i_stage_busy,
    input logic                    i_extract_busy,
    input logic                    i_csum_busy,
    input logic                    i_pick
);

  localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES + 2;
  localparam int unsigned WAIT_W = 4;

  logic                    started_r = 1'b0;
  logic                    held_r;
  logic   [    WORD_W-1:0] out_word;
  logic   [    WORD_W-1:0] out_word_r;
  logic                    take;
  logic                    out_first;
  logic                    skid_index;
  logic                    rd_ptr;
  logic   [           1:0] level;

  logic                    o_s_tready;
  logic                    o_m_tvalid;
  logic   [    BEAT_W-1:0] o_m_tdata;
  logic   [BEAT_BYTES-1:0] o_m_tkeep;
  logic                    o_m_tlast;
  logic                    o_m_tuser;
  logic   [   PHASE_W-1:0] o_phase;
  logic   [     WIN_W-1:0] o_win;
  logic                    o_win_valid;
  parse_t                  o_init;
  logic                    o_idle;
  logic                    o_old_gen;
  logic                    o_pkt_in;

  logic   [           2:0] o_count;
  logic                    o_watching;
  logic   [           1:0] o_ahead;
  logic   [    WORD_W-1:0] o_watch_word;
  logic   [    WAIT_W-1:0] o_waits;

  gdp_prs_ingress u_dut (.*);

  gdp_prs_ingress_track #(
      .WAIT_W(WAIT_W)
  ) u_track (
      .*,
      .i_in_ready (o_s_tready),
      .i_out_valid(o_m_tvalid)
  );

  assign out_word = {o_m_tuser, o_m_tlast, o_m_tkeep, o_m_tdata};
  assign take = o_m_tvalid & i_m_tready;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    held_r     <= i_rst_n & o_m_tvalid & ~i_m_tready;
    out_word_r <= out_word;
  end

  // Start in reset with scan off
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
  end

`ifdef GDP_FORMAL_PROGRESS
  // Hold the pipeline only while extraction has a PHV for the output buffer
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      m_stall_with_phv : assume (i_advance || i_extract_busy);
    end
  end
`endif

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && !i_rst_n) begin
      a_reset_quiet : assert (!o_s_tready && !o_m_tvalid);
    end
    if (started_r && i_rst_n) begin
      a_order : assert (!(take && o_watching && o_ahead == '0) || out_word == o_watch_word);
      a_no_extra : assert (!o_m_tvalid || o_count != '0);
      a_out_held : assert (!held_r || o_m_tvalid);
      a_out_stable : assert (!held_r || out_word == out_word_r);
      a_progress : assert (!o_watching || o_waits < WAIT_W'(WAIT_BOUND));
    end
  end

  // Locate the watched beat in the output register or the skid
  assign rd_ptr     = u_dut.rd_ptr_r;
  assign level      = u_dut.level_r;
  assign out_first  = u_dut.m_valid_r && o_ahead == '0;
  assign skid_index = rd_ptr ^ (o_ahead[0] ^ u_dut.m_valid_r);

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_count : assert (o_count == 3'(level) + 3'(u_dut.m_valid_r));
      a_level_range : assert (level <= 2'd2);
      a_ready_room : assert (!u_dut.s_ready_r || level != 2'd2);
      a_skid_wr : assert (u_dut.wr_ptr_r == (rd_ptr ^ level[0]));
      a_ahead_range : assert (!o_watching || 3'(o_ahead) < o_count);
      a_watch_out : assert (!(o_watching && out_first) || u_dut.m_beat_r == o_watch_word);
      a_watch_skid :
      assert (!(o_watching && !out_first) || u_dut.skid_entries[skid_index].beat == o_watch_word);
    end
  end

  // Reach a stalled output and a watched beat leaving behind two others
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_held : cover (held_r && take);
      c_watched_third : cover (take && o_watching && o_ahead == '0 && o_waits >= WAIT_W'(2));
      c_full : cover (o_count == 3'd3);
    end
  end

endmodule
