// PHV buffer proof harness

module gdp_prs_out_formal
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_test_enable,
    input logic                  i_phv_valid,
    input logic      [PHV_W-1:0] i_phv,
    input phv_info_t             i_info,
    input logic                  i_csum_valid,
    input csum_t                 i_csum,
    input logic                  i_phv_ready,
    input logic                  i_pick
);

  localparam int unsigned OUT_W = PHV_W + NUM_INSTANCES + PROG_IDX_W + OFFSET_W + 2 * CSUM_W + 1 +
      CAUSE_BITS;
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] WAIT_BOUND = WAIT_W'(2);

  logic                           started_r = 1'b0;
  logic                           held_r;
  logic                           stall_ready_r;
  logic       [        OUT_W-1:0] out_word;
  logic       [        OUT_W-1:0] out_word_r;
  logic                           take;
  logic                           rd_ptr;
  logic                           watch_index;
  logic                           newest_index;

  logic                           o_phv_valid;
  logic       [        PHV_W-1:0] o_phv_data;
  logic       [NUM_INSTANCES-1:0] o_phv_bitmap;
  logic       [   PROG_IDX_W-1:0] o_phv_prog;
  logic       [     OFFSET_W-1:0] o_phv_offset;
  logic       [       CSUM_W-1:0] o_phv_l4_csum;
  logic       [       CSUM_W-1:0] o_phv_l4_sum;
  logic                           o_phv_error;
  logic       [   CAUSE_BITS-1:0] o_phv_cause;
  logic                           o_advance;
  prs_event_t                     o_event;
  logic                           o_busy;

  logic       [              1:0] o_count;
  logic                           o_fresh;
  logic                           o_expect_valid;
  logic                           o_expect_advance;
  logic                           o_watching;
  logic                           o_ahead;
  logic                           o_watch_fresh;
  logic       [        OUT_W-1:0] o_watch_word;
  logic       [       WAIT_W-1:0] o_waits;
  logic       [        PHV_W-1:0] o_watch_phv;
  phv_info_t                      o_watch_info;
  csum_t                          o_watch_csum;

  gdp_prs_out u_dut (.*);

  gdp_prs_out_track #(
      .WAIT_W(WAIT_W)
  ) u_track (
      .*,
      .i_out_valid(o_phv_valid),
      .i_advance  (o_advance)
  );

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
  assign take = o_phv_valid & i_phv_ready;

  always_ff @(posedge i_clk) begin
    started_r     <= 1'b1;
    held_r        <= i_rst_n & o_phv_valid & ~i_phv_ready;
    stall_ready_r <= i_rst_n & ~o_advance & i_phv_ready;
    out_word_r    <= out_word;
  end

  // Start in reset, scan off, checksums a cycle after their PHV, PHVs two cycles apart
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
    if (started_r && i_rst_n) begin
      m_csum_after_phv : assume (i_csum_valid == o_fresh);
      m_phv_apart : assume (!(o_fresh && i_phv_valid));
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_advance : assert (o_advance == o_expect_advance);
      a_valid : assert (o_phv_valid == o_expect_valid);
      a_valid_held : assert (!held_r || o_phv_valid);
      a_stable : assert (!held_r || out_word == out_word_r);
      a_order : assert (!(take && o_watching && !o_ahead) || out_word == o_watch_word);
      a_progress : assert (!o_watching || o_waits < WAIT_BOUND);
      a_stall_ends : assert (!stall_ready_r || o_advance);
      a_count_range : assert (o_count <= 2'd2);
    end
  end

  // Locate the watched and the newest entry
  assign rd_ptr       = u_dut.rd_ptr_r;
  assign watch_index  = rd_ptr ^ o_ahead;
  assign newest_index = rd_ptr ^ (o_count == 2'd2);

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_head_alloc : assert (u_dut.alloc_r[rd_ptr] == (o_count != '0));
      a_second_alloc : assert (u_dut.alloc_r[~rd_ptr] == (o_count == 2'd2));
      a_wr_ptr : assert (u_dut.wr_ptr_r == (rd_ptr ^ o_count[0]));
      a_csum_ptr : assert (u_dut.csum_ptr_r == (o_fresh ? newest_index : u_dut.wr_ptr_r));
      a_fresh_alloc : assert (!o_fresh || o_count != '0);
      a_head_done : assert (u_dut.done_r[rd_ptr] == o_expect_valid);
      a_second_done : assert (u_dut.done_r[~rd_ptr] == (o_count == 2'd2 && !o_fresh));
      a_valid_reg : assert (u_dut.valid_r == o_expect_valid);
      a_ahead_range : assert (!o_watching || (o_count != '0 && (!o_ahead || o_count == 2'd2)));
      a_watch_fresh : assert (!o_watch_fresh || (o_fresh && watch_index == newest_index));
      a_watch_waits : assert (!(o_watching && o_waits != '0) || (!o_ahead && !o_watch_fresh));
      a_watch_phv : assert (!o_watching || u_dut.entry_phv[watch_index] == o_watch_phv);
      a_watch_info : assert (!o_watching || u_dut.info_r[watch_index] == o_watch_info);
      a_watch_csum :
      assert (!o_watching || o_watch_fresh || u_dut.csum_r[watch_index] == o_watch_csum);
    end
  end

  // Reach a stall, a full buffer draining and the watched PHV leaving behind another
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_stall : cover (!o_advance && i_phv_ready);
      c_held : cover (held_r && take);
      c_watched_second : cover (take && o_watching && !o_ahead && o_count == 2'd2);
    end
  end

endmodule
