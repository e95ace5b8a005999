// Ingress proof harness

module gdp_ma_ingress_formal
  import gdp_pkg::PHV_W;
  import gdp_pkg::NUM_INSTANCES;
  import gdp_pkg::PROG_IDX_W;
  import gdp_pkg::OFFSET_W;
  import gdp_pkg::CSUM_W;
  import gdp_pkg::NUM_BANKS;
  import gdp_ma_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_test_enable,
    input logic                    i_phv_valid,
    input logic                    i_phv_tag,
    input logic                    i_phv_error,
    input logic                    i_advance,
    input logic                    i_enable,
    input logic                    i_active_bank,
    input ma_cfg_t [NUM_BANKS-1:0] i_cfg,
    input logic                    i_clearing,
    input logic                    i_ra_start,
    input logic                    i_ra_write,
    input logic                    i_pick
);

  localparam logic [RA_WAIT_W-1:0] RA_LIMIT = RA_WAIT_W'(RA_WAIT_SLOTS);

  logic                         started_r = 1'b0;
  logic                         checking;
  logic                         tag_r;

  // Inputs, with the data that admission never reads cut to zero
  logic     [        PHV_W-1:0] phv_data;
  logic     [NUM_INSTANCES-1:0] phv_bitmap;
  ma_meta_t                     meta;
  logic                         accept;
  logic                         pass;

  // Register access environment
  logic                         ra_busy_r;
  logic                         ra_write_r;
  logic                         ra_done_r;

  logic     [       LAST_CYC:0] slot_valid;
  logic                         watched_at_end;
  logic                         phv_at_end;

  logic                         o_phv_ready;
  slot_t    [       LAST_CYC:0] o_slot;
  logic     [        PHV_W-1:0] o_key_phv;
  logic     [        PHV_W-1:0] o_sel_phv;
  logic     [        PHV_W-1:0] o_carry_phv;
  ma_meta_t                     o_carry_meta;
  logic                         o_busy;
  logic     [    NUM_BANKS-1:0] o_bank_busy;
  logic                         o_ev_phv_in;
  logic                         o_ev_bypass;
  logic                         o_ev_input_error;

  logic                         o_phv_admit;
  logic                         o_ra_admit;
  logic                         o_opportunity;
  logic                         o_phv_waited;
  logic                         o_ra_pending;
  logic                         o_accepted;
  logic                         o_picked;
  logic     [              1:0] o_waiting;
  logic     [              1:0] o_level;
  logic     [    RA_WAIT_W-1:0] o_ra_count;
  logic                         o_watch_idle;
  logic                         o_watch_waiting;
  logic                         o_watch_in_slot;
  logic     [              1:0] o_watch_ahead;
  logic     [              3:0] o_watch_cycle;
  ma_meta_t                     o_watch_meta;
  logic                         o_watch_bank;
  logic                         o_watch_pass;

  assign phv_data   = '0;
  assign phv_bitmap = NUM_INSTANCES'(i_phv_tag);

  always_comb begin
    meta        = '0;
    meta.bitmap = phv_bitmap;
    meta.error  = i_phv_error;
  end

  gdp_ma_ingress u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_enable   (i_test_enable),
      .i_phv_valid     (i_phv_valid),
      .o_phv_ready     (o_phv_ready),
      .i_phv_data      (phv_data),
      .i_phv_bitmap    (phv_bitmap),
      .i_phv_prog      ('0),
      .i_phv_offset    ('0),
      .i_phv_l4_csum   ('0),
      .i_phv_l4_sum    ('0),
      .i_phv_error     (i_phv_error),
      .i_advance       (i_advance),
      .i_enable        (i_enable),
      .i_active_bank   (i_active_bank),
      .i_cfg           (i_cfg),
      .i_clearing      (i_clearing),
      .i_ra_busy       (ra_busy_r),
      .i_ra_write      (ra_write_r),
      .o_slot          (o_slot),
      .o_key_phv       (o_key_phv),
      .o_sel_phv       (o_sel_phv),
      .o_carry_phv     (o_carry_phv),
      .o_carry_meta    (o_carry_meta),
      .o_busy          (o_busy),
      .o_bank_busy     (o_bank_busy),
      .o_ev_phv_in     (o_ev_phv_in),
      .o_ev_bypass     (o_ev_bypass),
      .o_ev_input_error(o_ev_input_error)
  );

  assign accept = i_phv_valid && o_phv_ready;
  assign pass = ((phv_bitmap & i_cfg[i_active_bank].gw_mask) == i_cfg[i_active_bank].gw_value) &&
      !i_phv_error;

  gdp_ma_ingress_track u_track (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (accept),
      .i_meta    (meta),
      .i_bank    (i_active_bank),
      .i_pass    (pass),
      .i_pick    (i_pick),
      .i_advance (i_advance),
      .i_clearing(i_clearing),
      .i_ra_busy (ra_busy_r),
      .i_slot    (o_slot),
      .*
  );

  // Raise the access freely and drop it after cycle 8 of its slot, as the register file does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_busy_r <= 1'b0;
      ra_done_r <= 1'b0;
    end else begin
      ra_done_r <= i_advance && o_slot[CYC_UPDATE].valid && (o_slot[CYC_UPDATE].kind != SLOT_PHV);
      if (ra_busy_r) begin
        ra_busy_r <= !ra_done_r;
      end else begin
        ra_busy_r <= i_ra_start;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ra_busy_r) begin
      ra_write_r <= i_ra_write;
    end
  end

  always_comb begin
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      slot_valid[cycle] = o_slot[cycle].valid;
    end
  end

  assign phv_at_end = o_slot[CYC_WRITE_BACK].valid && (o_slot[CYC_WRITE_BACK].kind == SLOT_PHV);
  assign watched_at_end = o_watch_in_slot && (o_watch_cycle == 4'(CYC_WRITE_BACK));

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    tag_r     <= i_phv_tag;
  end

  assign checking = started_r && i_rst_n;

  // Start in reset with scan off and tag only the watched PHV
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_scan_off : assume (!i_test_enable);
    if (checking && o_accepted) begin
      m_tag : assume (tag_r == (o_picked && o_watch_idle));
    end
  end

  // Check admission, order and the skid
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_slots_apart : assert ((slot_valid & (slot_valid >> 1)) == '0);
      a_admit_has_phv : assert (!o_phv_admit || o_phv_waited);
      a_admit_in_opportunity : assert (!(o_phv_admit || o_ra_admit) || o_opportunity);
      a_opportunity_taken :
      assert (!(o_opportunity && o_phv_waited) || (o_phv_admit || o_ra_admit));
      a_skid_bound : assert (o_level <= 2'd2);
      a_waiting_bound : assert (o_waiting <= o_level);
      a_watch_slot :
      assert (!o_watch_in_slot || (o_slot[o_watch_cycle].valid &&
                                                  o_slot[o_watch_cycle].kind == SLOT_PHV &&
                                                  o_slot[o_watch_cycle].bank == o_watch_bank &&
                                                  o_slot[o_watch_cycle].apply == o_watch_pass));
      a_watch_meta : assert (!watched_at_end || o_carry_meta == o_watch_meta);
      a_tag_once : assert (!phv_at_end || o_carry_meta.bitmap[0] == watched_at_end);
    end
  end

  // Check the register access slot
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_ra_once : assert (!o_ra_admit || o_ra_pending);
      a_ra_kind :
      assert (!o_ra_admit || o_slot[CYC_ADMIT].kind ==
                          (ra_write_r ? SLOT_REG_WRITE : SLOT_REG_READ));
      a_ra_free_slot : assert (!(o_opportunity && o_ra_pending && !o_phv_waited) || o_ra_admit);
      a_ra_urgent :
      assert (!(o_opportunity && o_ra_pending && o_ra_count == RA_LIMIT) || o_ra_admit);
      a_ra_bound : assert (o_ra_count <= RA_LIMIT);
    end
  end

  // Reach an access taken after 32 PHVs and a watched PHV behind a full skid
  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_ra_urgent : cover (o_ra_admit && o_ra_count == RA_LIMIT && o_phv_waited);
      c_watch_behind : cover (o_phv_admit && o_watch_waiting && o_watch_ahead == 2'd1);
      c_watch_end : cover (watched_at_end && o_watch_pass && o_watch_bank);
    end
  end

endmodule
