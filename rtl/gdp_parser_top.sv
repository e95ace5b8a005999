// Gerlach-DPRS parser top level

module gdp_parser_top
  import gdp_pkg::*;
  import gdp_prs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // Packet input from the MAC
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    BEAT_W-1:0] i_s_tdata,
    input  logic [BEAT_BYTES-1:0] i_s_tkeep,
    input  logic                  i_s_tlast,
    input  logic                  i_s_tuser,

    // Packet output to the packet buffer
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [BEAT_BYTES-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic                  o_m_tuser,

    // PHV and metadata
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

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // Register file outputs
  logic                                    enable;
  start_t                                  start;
  logic       [ PROG_IDX_W-1:0]            default_prog;
  logic       [ PROG_IDX_W-1:0]            error_prog;
  logic                                    commit;
  logic       [ENTRY_IDX_W-1:0]            commit_idx;
  entry_t                                  commit_entry;
  logic       [ENTRY_IDX_W-1:0]            read_idx;
  entry_t                                  read_entry;

  // Pipeline control
  logic                                    advance;
  logic       [    PHASE_W-1:0]            phase;
  logic                                    ingress_idle;
  logic                                    ingress_old_gen;
  logic       [ NUM_STAGES-1:0]            stage_busy;
  logic       [ NUM_STAGES-1:0]            stage_old_gen;
  logic                                    extract_busy;
  logic                                    csum_busy;
  logic                                    out_busy;
  logic                                    pkt_in;
  prs_event_t                              phv_event;

  // Stage chain, index 0 from the ingress and index NUM_STAGES into extraction
  logic       [   NUM_STAGES:0][WIN_W-1:0] win_x;
  logic       [   NUM_STAGES:0][WIN_W-1:0] win_y;
  logic       [   NUM_STAGES:0]            win_x_valid;
  logic       [   NUM_STAGES:0]            win_y_valid;
  parse_t     [   NUM_STAGES:0]            chain;
  parse_t     [ NUM_STAGES-1:0]            state_x;
  logic       [      WIN_W-1:0]            ingress_win;
  logic                                    ingress_win_valid;

  // TCAM ports
  key_t       [ NUM_STAGES-1:0]            key;
  logic       [ NUM_STAGES-1:0]            hit;
  action_t    [ NUM_STAGES-1:0]            action;

  // Extraction, checksum and output
  logic       [      WIN_W-1:0]            extract_win;
  parse_t                                  extract_state;
  logic                                    csum_start;
  logic                                    phv_valid;
  logic       [      PHV_W-1:0]            phv;
  phv_info_t                               phv_info;
  logic                                    csum_valid;
  csum_t                                   csum;

  // Register file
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
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_enable         (enable),
      .o_start          (start),
      .o_default_prog   (default_prog),
      .o_error_prog     (error_prog),
      .o_commit         (commit),
      .o_commit_idx     (commit_idx),
      .o_commit_entry   (commit_entry),
      .o_read_idx       (read_idx),
      .i_read_entry     (read_entry),
      .i_ingress_idle   (ingress_idle),
      .i_stage_busy     (stage_busy),
      .i_extract_busy   (extract_busy),
      .i_csum_busy      (csum_busy),
      .i_out_busy       (out_busy),
      .i_ingress_old_gen(ingress_old_gen),
      .i_old_gen        (stage_old_gen),
      .i_pkt_in         (pkt_in),
      .i_phv_event      (phv_event)
  );

  // Input skid, packet output and window capture
  gdp_prs_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_enable (i_test_enable),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (o_s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_tuser     (i_s_tuser),
      .o_m_tvalid    (o_m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (o_m_tdata),
      .o_m_tkeep     (o_m_tkeep),
      .o_m_tlast     (o_m_tlast),
      .o_m_tuser     (o_m_tuser),
      .i_enable      (enable),
      .i_start       (start),
      .i_default_prog(default_prog),
      .i_error_prog  (error_prog),
      .i_advance     (advance),
      .i_stage_busy  (stage_busy),
      .i_extract_busy(extract_busy),
      .i_csum_busy   (csum_busy),
      .o_phase       (phase),
      .o_win         (ingress_win),
      .o_win_valid   (ingress_win_valid),
      .o_init        (chain[0]),
      .o_idle        (ingress_idle),
      .o_old_gen     (ingress_old_gen),
      .o_pkt_in      (pkt_in)
  );

  // Stage 1 takes both turns' windows from the capture
  assign win_x[0]       = ingress_win;
  assign win_y[0]       = ingress_win;
  assign win_x_valid[0] = ingress_win_valid;
  assign win_y_valid[0] = ingress_win_valid;

  // Parse stages
  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    gdp_prs_stage u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_test_enable(i_test_enable),
        .i_advance    (advance),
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
        .i_hit        (hit[stage]),
        .i_action     (action[stage]),
        .o_busy       (stage_busy[stage]),
        .o_old_gen    (stage_old_gen[stage])
    );
  end

  // Parse graph entries
  gdp_prs_tcam u_tcam (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_enable (i_test_enable),
      .i_advance     (advance),
      .i_key         (key),
      .o_hit         (hit),
      .o_action      (action),
      .i_commit      (commit),
      .i_commit_idx  (commit_idx),
      .i_commit_entry(commit_entry),
      .i_read_idx    (read_idx),
      .o_read_entry  (read_entry)
  );

  // Header extraction into the PHV
  gdp_prs_extract u_extract (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_advance    (advance),
      .i_phase      (phase),
      .i_win_x      (win_x[NUM_STAGES]),
      .i_win_y      (win_y[NUM_STAGES]),
      .i_win_x_valid(win_x_valid[NUM_STAGES]),
      .i_win_y_valid(win_y_valid[NUM_STAGES]),
      .i_in         (chain[NUM_STAGES]),
      .i_x_hdrs     (state_x[NUM_STAGES-1].hdrs),
      .o_win        (extract_win),
      .o_state      (extract_state),
      .o_csum_start (csum_start),
      .o_phv_valid  (phv_valid),
      .o_phv        (phv),
      .o_info       (phv_info),
      .o_busy       (extract_busy)
  );

  // Checksum metadata
  gdp_prs_csum u_csum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(advance),
      .i_start  (csum_start),
      .i_win    (extract_win),
      .i_state  (extract_state),
      .o_valid  (csum_valid),
      .o_csum   (csum),
      .o_busy   (csum_busy)
  );

  // PHV output buffer
  gdp_prs_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_enable(i_test_enable),
      .i_phv_valid  (phv_valid),
      .i_phv        (phv),
      .i_info       (phv_info),
      .i_csum_valid (csum_valid),
      .i_csum       (csum),
      .o_phv_valid  (o_phv_valid),
      .i_phv_ready  (i_phv_ready),
      .o_phv_data   (o_phv_data),
      .o_phv_bitmap (o_phv_bitmap),
      .o_phv_prog   (o_phv_prog),
      .o_phv_offset (o_phv_offset),
      .o_phv_l4_csum(o_phv_l4_csum),
      .o_phv_l4_sum (o_phv_l4_sum),
      .o_phv_error  (o_phv_error),
      .o_phv_cause  (o_phv_cause),
      .o_advance    (advance),
      .o_event      (phv_event),
      .o_busy       (out_busy)
  );

endmodule
