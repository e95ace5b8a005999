// Output buffer proof harness

module gdp_ma_out_formal
  import gdp_pkg::*;
  import gdp_ma_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_test_enable,
    input logic                 i_valid,
    input logic     [PHV_W-1:0] i_phv,
    input ma_meta_t             i_meta,
    input logic                 i_phv_ready,
    input logic                 i_pick
);

  localparam int unsigned OUT_W = PHV_W + $bits(ma_meta_t);

  logic                     started_r = 1'b0;
  logic                     held_r;
  logic                     stalled_r;
  logic [        OUT_W-1:0] in_word;
  logic [        OUT_W-1:0] in_word_r;
  logic [        OUT_W-1:0] out_word;
  logic [        OUT_W-1:0] out_word_r;
  logic [        OUT_W-1:0] head_word;
  logic [        OUT_W-1:0] tail_word;
  logic                     push;
  logic                     take;
  logic                     tag_out;

  logic                     o_advance;
  logic                     o_busy;
  logic                     o_phv_valid;
  logic [        PHV_W-1:0] o_phv_data;
  logic [NUM_INSTANCES-1:0] o_phv_bitmap;
  logic [   PROG_IDX_W-1:0] o_phv_prog;
  logic [     OFFSET_W-1:0] o_phv_offset;
  logic [       CSUM_W-1:0] o_phv_l4_csum;
  logic [       CSUM_W-1:0] o_phv_l4_sum;
  logic                     o_phv_error;

  logic [              1:0] o_count;
  logic                     o_watching;
  logic                     o_ahead;
  logic [        OUT_W-1:0] o_watch_word;

  gdp_ma_out u_dut (.*);

  gdp_ma_out_track u_track (
      .*,
      .i_word     (in_word),
      .i_advance  (o_advance),
      .i_out_valid(o_phv_valid)
  );

  assign in_word = {
    i_phv, i_meta.bitmap, i_meta.prog, i_meta.offset, i_meta.l4_csum, i_meta.l4_sum, i_meta.error
  };
  assign out_word = {
    o_phv_data, o_phv_bitmap, o_phv_prog, o_phv_offset, o_phv_l4_csum, o_phv_l4_sum, o_phv_error
  };
  assign head_word = {
    u_dut.head_phv_r,
    u_dut.head_meta_r.bitmap,
    u_dut.head_meta_r.prog,
    u_dut.head_meta_r.offset,
    u_dut.head_meta_r.l4_csum,
    u_dut.head_meta_r.l4_sum,
    u_dut.head_meta_r.error
  };
  assign tail_word = {
    u_dut.tail_phv_r,
    u_dut.tail_meta_r.bitmap,
    u_dut.tail_meta_r.prog,
    u_dut.tail_meta_r.offset,
    u_dut.tail_meta_r.l4_csum,
    u_dut.tail_meta_r.l4_sum,
    u_dut.tail_meta_r.error
  };
  assign push = i_valid & o_advance;
  assign take = o_phv_valid & i_phv_ready;
  assign tag_out = o_phv_data[0];

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    held_r     <= i_rst_n & o_phv_valid & ~i_phv_ready;
    stalled_r  <= i_rst_n & i_valid & ~o_advance;
    in_word_r  <= in_word;
    out_word_r <= out_word;
  end

  // Start in reset with scan off, hold a stalled cycle 8 and mark only the watched PHV
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
    if (started_r && i_rst_n && stalled_r) begin
      m_valid_held : assume (i_valid);
      m_word_held : assume (in_word == in_word_r);
    end
    if (i_rst_n && push) begin
      m_tag : assume (i_phv[0] == (i_pick && !o_watching));
    end
  end

  // Check the properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_count_range : assert (o_count <= 2'd2);
      a_valid : assert (o_phv_valid == (o_count != '0));
      a_advance : assert (o_advance == (o_count != 2'd2));
      a_valid_held : assert (!held_r || o_phv_valid);
      a_stable : assert (!held_r || out_word == out_word_r);
      a_order : assert (!take || tag_out == (o_watching && !o_ahead));
      a_watch_word : assert (!(take && o_watching && !o_ahead) || out_word == o_watch_word);
    end
  end

  // Check the induction lemmas
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_head_valid : assert (u_dut.head_valid_r == (o_count != '0));
      a_tail_valid : assert (u_dut.tail_valid_r == (o_count == 2'd2));
      a_ahead_range : assert (!o_watching || (o_count != '0 && (!o_ahead || o_count == 2'd2)));
      a_watch_head : assert (!(o_watching && !o_ahead) || head_word == o_watch_word);
      a_watch_tail : assert (!(o_watching && o_ahead) || tail_word == o_watch_word);
      a_tag_head : assert (!u_dut.head_valid_r || u_dut.head_phv_r[0] == (o_watching && !o_ahead));
      a_tag_tail : assert (!u_dut.tail_valid_r || u_dut.tail_phv_r[0] == (o_watching && o_ahead));
    end
  end

  // Reach a full buffer and the watched PHV leaving behind another after a stall
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      c_full_take : cover (!o_advance && take);
      c_watched_second : cover (take && o_watching && !o_ahead && held_r && stalled_r);
    end
  end

endmodule
