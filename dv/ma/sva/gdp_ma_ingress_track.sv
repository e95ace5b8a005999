// Ingress observer

module gdp_ma_ingress_track
  import gdp_ma_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_accept,
    input ma_meta_t              i_meta,
    input logic                  i_bank,
    input logic                  i_pass,
    input logic                  i_pick,
    input logic                  i_advance,
    input logic                  i_clearing,
    input logic                  i_ra_busy,
    input slot_t    [LAST_CYC:0] i_slot,

    // Admissions at the last edge, seen in cycle 0
    output logic o_phv_admit,
    output logic o_ra_admit,
    output logic o_opportunity,
    output logic o_phv_waited,
    output logic o_ra_pending,
    output logic o_accepted,
    output logic o_picked,

    output logic     [          1:0] o_waiting,
    output logic     [          1:0] o_level,
    output logic     [RA_WAIT_W-1:0] o_ra_count,
    output logic                     o_watch_idle,
    output logic                     o_watch_waiting,
    output logic                     o_watch_in_slot,
    output logic     [          1:0] o_watch_ahead,
    output logic     [          3:0] o_watch_cycle,
    output ma_meta_t                 o_watch_meta,
    output logic                     o_watch_bank,
    output logic                     o_watch_pass
);

  typedef enum logic [1:0] {
    WATCH_IDLE = 2'd0,
    WATCH_WAIT = 2'd1,
    WATCH_SLOT = 2'd2
  } watch_e;

  // Last cycle
  logic                     advance_r;
  logic                     opportunity_r;
  logic                     accept_r;
  logic                     pick_r;
  ma_meta_t                 meta_r;
  logic                     bank_r;
  logic                     pass_r;
  logic                     busy_r;

  // Counts
  logic     [          1:0] waiting_r;
  logic     [          1:0] level_r;
  logic                     issued_r;
  logic     [RA_WAIT_W-1:0] ra_count_r;
  logic                     phv_admit;
  logic                     ra_admit;
  logic                     phv_waited;
  logic                     ra_pending;
  logic                     pop;

  // Watched PHV
  watch_e                   watch_r;
  logic     [          1:0] ahead_r;
  logic     [          3:0] cycle_r;
  ma_meta_t                 watch_meta_r;
  logic                     watch_bank_r;
  logic                     watch_pass_r;

  // Delay the handshake and the admission conditions by one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r     <= 1'b0;
      opportunity_r <= 1'b0;
      accept_r      <= 1'b0;
      busy_r        <= 1'b0;
    end else begin
      advance_r     <= i_advance;
      opportunity_r <= i_advance && !i_clearing && !i_slot[CYC_ADMIT].valid;
      accept_r      <= i_accept;
      busy_r        <= i_ra_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_r <= i_pick;
    meta_r <= i_meta;
    bank_r <= i_bank;
    pass_r <= i_pass;
  end

  // Classify the slot that the last advance put in cycle 0
  assign phv_admit = advance_r && i_slot[CYC_ADMIT].valid && (i_slot[CYC_ADMIT].kind == SLOT_PHV);
  assign ra_admit = advance_r && i_slot[CYC_ADMIT].valid && (i_slot[CYC_ADMIT].kind != SLOT_PHV);
  assign phv_waited = (waiting_r != '0) || accept_r;
  assign ra_pending = busy_r && !issued_r;
  assign pop = advance_r && i_slot[CYC_HASH].valid && (i_slot[CYC_HASH].kind == SLOT_PHV);

  // Count waiting PHVs, the skid and the PHVs admitted ahead of a pending access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r  <= '0;
      level_r    <= '0;
      issued_r   <= 1'b0;
      ra_count_r <= '0;
    end else begin
      waiting_r <= waiting_r + 2'(accept_r) - 2'(phv_admit);
      level_r   <= level_r + 2'(accept_r) - 2'(pop);
      issued_r  <= busy_r && (issued_r || ra_admit);
      if (!ra_pending || ra_admit) begin
        ra_count_r <= '0;
      end else if (phv_admit && ra_count_r != '1) begin
        ra_count_r <= ra_count_r + 1'b1;
      end
    end
  end

  // Follow one picked PHV from its handshake to cycle 8
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= WATCH_IDLE;
      ahead_r <= '0;
      cycle_r <= '0;
    end else begin
      case (watch_r)
        WATCH_IDLE: begin
          if (accept_r && pick_r) begin
            if (waiting_r == '0 && phv_admit) begin
              watch_r <= WATCH_SLOT;
              cycle_r <= 4'(i_advance);
            end else begin
              watch_r <= WATCH_WAIT;
              ahead_r <= waiting_r - 2'(phv_admit);
            end
          end
        end
        WATCH_WAIT: begin
          if (phv_admit) begin
            if (ahead_r == '0) begin
              watch_r <= WATCH_SLOT;
              cycle_r <= 4'(i_advance);
            end else begin
              ahead_r <= ahead_r - 1'b1;
            end
          end
        end
        default: begin
          if (i_advance) begin
            if (cycle_r == 4'(LAST_CYC)) begin
              watch_r <= WATCH_IDLE;
            end else begin
              cycle_r <= cycle_r + 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_r == WATCH_IDLE && accept_r && pick_r) begin
      watch_meta_r <= meta_r;
      watch_bank_r <= bank_r;
      watch_pass_r <= pass_r;
    end
  end

  assign o_phv_admit = phv_admit;
  assign o_ra_admit = ra_admit;
  assign o_opportunity = opportunity_r;
  assign o_phv_waited = phv_waited;
  assign o_ra_pending = ra_pending;
  assign o_accepted = accept_r;
  assign o_picked = pick_r;
  assign o_waiting = waiting_r;
  assign o_level = level_r;
  assign o_ra_count = ra_count_r;
  assign o_watch_idle = (watch_r == WATCH_IDLE);
  assign o_watch_waiting = (watch_r == WATCH_WAIT);
  assign o_watch_in_slot = (watch_r == WATCH_SLOT);
  assign o_watch_ahead = ahead_r;
  assign o_watch_cycle = cycle_r;
  assign o_watch_meta = watch_meta_r;
  assign o_watch_bank = watch_bank_r;
  assign o_watch_pass = watch_pass_r;

endmodule
