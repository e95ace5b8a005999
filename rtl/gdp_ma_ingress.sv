// Match-action ingress

module gdp_ma_ingress
  // gdp_pkg has a slot_t of its own, so only the names needed from it are imported
  import gdp_pkg::PHV_W;
  import gdp_pkg::NUM_INSTANCES;
  import gdp_pkg::PROG_IDX_W;
  import gdp_pkg::OFFSET_W;
  import gdp_pkg::CSUM_W;
  import gdp_pkg::NUM_BANKS;
  import gdp_ma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_enable,

    // PHV input
    input  logic                     i_phv_valid,
    output logic                     o_phv_ready,
    input  logic [        PHV_W-1:0] i_phv_data,
    input  logic [NUM_INSTANCES-1:0] i_phv_bitmap,
    input  logic [   PROG_IDX_W-1:0] i_phv_prog,
    input  logic [     OFFSET_W-1:0] i_phv_offset,
    input  logic [       CSUM_W-1:0] i_phv_l4_csum,
    input  logic [       CSUM_W-1:0] i_phv_l4_sum,
    input  logic                     i_phv_error,

    // Pipeline control and configuration
    input logic                    i_advance,
    input logic                    i_enable,
    input logic                    i_active_bank,
    // Only the gateway fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input ma_cfg_t [NUM_BANKS-1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_clearing,

    // Register access
    input logic i_ra_busy,
    input logic i_ra_write,

    // Slots and PHV copies
    output slot_t    [LAST_CYC:0] o_slot,
    output logic     [ PHV_W-1:0] o_key_phv,
    output logic     [ PHV_W-1:0] o_sel_phv,
    output logic     [ PHV_W-1:0] o_carry_phv,
    output ma_meta_t              o_carry_meta,

    // Status and events
    output logic                 o_busy,
    output logic [NUM_BANKS-1:0] o_bank_busy,
    output logic                 o_ev_phv_in,
    output logic                 o_ev_bypass,
    output logic                 o_ev_input_error
);

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(SKID_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] SKID_FULL = LEVEL_W'(SKID_DEPTH);
  localparam logic [RA_WAIT_W-1:0] RA_WAIT_LIMIT = RA_WAIT_W'(RA_WAIT_SLOTS);

  // PHV copies, loaded as their slot leaves cycles 1, 3, 5 and 7
  localparam int unsigned NUM_COPIES = 4;
  localparam int unsigned SEL_COPY = 2;
  localparam int unsigned CARRY_COPY = 3;

  // PHV with its metadata, as held in the skid and in every copy
  typedef struct packed {
    logic [PHV_W-1:0] phv;
    ma_meta_t         meta;
  } phv_entry_t;

  // Bank and gateway result of a skid entry
  typedef struct packed {
    logic bank;
    logic pass;
  } skid_tag_t;

  // Input side
  logic                           ready_r;
  logic                           ready_nxt;
  logic                           phv_ready;
  logic                           accept;
  ma_meta_t                       in_meta;
  logic       [NUM_INSTANCES-1:0] gw_mask;
  logic       [NUM_INSTANCES-1:0] gw_value;
  logic                           in_pass;
  phv_entry_t                     skid_in;
  skid_tag_t                      tag_in;

  // Skid
  logic                           wr_ptr_r;
  logic                           admit_ptr_r;
  logic                           rd_ptr_r;
  logic       [      LEVEL_W-1:0] level_r;
  logic       [      LEVEL_W-1:0] level_nxt;
  logic       [      LEVEL_W-1:0] waiting_r;
  logic       [      LEVEL_W-1:0] waiting_nxt;
  logic       [   SKID_DEPTH-1:0] skid_load;
  logic       [   SKID_DEPTH-1:0] skid_clk;
  logic       [   SKID_DEPTH-1:0] skid_full;
  phv_entry_t                     skid_entries  [SKID_DEPTH];
  skid_tag_t                      skid_tags     [SKID_DEPTH];
  phv_entry_t                     head;
  skid_tag_t                      next_tag;
  logic                           pop;

  // Slots
  slot_t      [       LAST_CYC:0] slot_r;
  slot_t                          new_slot;
  logic       [       LAST_CYC:0] slot_valid;
  logic       [       LAST_CYC:0] slot_phv;
  logic       [       LAST_CYC:0] slot_reg;

  // Admission
  logic                           phv_waiting;
  logic                           opportunity;
  logic                           phv_admit;
  logic                           ra_admit;

  // Register access
  logic                           ra_issued_r;
  logic                           ra_issued_nxt;
  logic                           ra_pending;
  logic       [    RA_WAIT_W-1:0] ra_wait_r;
  logic       [    RA_WAIT_W-1:0] ra_wait_nxt;
  logic                           ra_urgent;

  // PHV copies
  logic       [   NUM_COPIES-1:0] copy_load;
  logic       [   NUM_COPIES-1:0] copy_clk;
  phv_entry_t [   NUM_COPIES-1:0] copies;

  // Status
  logic       [    NUM_BANKS-1:0] bank_busy;

  // Accept while the ready register is set
  assign phv_ready = ready_r & i_rst_n;
  assign accept = i_phv_valid & phv_ready;

  // Collect the metadata
  always_comb begin
    in_meta.error   = i_phv_error;
    in_meta.l4_sum  = i_phv_l4_sum;
    in_meta.l4_csum = i_phv_l4_csum;
    in_meta.offset  = i_phv_offset;
    in_meta.prog    = i_phv_prog;
    in_meta.bitmap  = i_phv_bitmap;
  end

  // Check the gateway against the active bank at the handshake. The bank's registers cannot
  // change while one of its PHVs is in flight, so the result equals the one at admission.
  assign gw_mask  = i_cfg[i_active_bank].gw_mask;
  assign gw_value = i_cfg[i_active_bank].gw_value;
  assign in_pass  = ((i_phv_bitmap & gw_mask) == gw_value) & ~i_phv_error;

  // Fill the skid entry
  always_comb begin
    skid_in.phv  = i_phv_data;
    skid_in.meta = in_meta;
    tag_in.bank  = i_active_bank;
    tag_in.pass  = in_pass;
  end

  // Write the skid entry through its own clock gate
  for (genvar index = 0; index < SKID_DEPTH; index++) begin : g_skid
    phv_entry_t entry_r;
    skid_tag_t  tag_r;

    assign skid_load[index] = accept & (wr_ptr_r == 1'(index));

    gdp_clock_gate u_skid_gate (
        .i_clk        (i_clk),
        .i_enable     (skid_load[index]),
        .i_test_enable(i_test_enable),
        .o_gclk       (skid_clk[index])
    );

    always_ff @(posedge skid_clk[index]) begin
      entry_r <= skid_in;
      tag_r   <= tag_in;
    end

    assign skid_entries[index] = entry_r;
    assign skid_tags[index] = tag_r;
    assign skid_full[index] = (level_r == SKID_FULL) | ((level_r != '0) & (rd_ptr_r == 1'(index)));
  end

  // Read the head and the next PHV to admit
  assign head = skid_entries[rd_ptr_r];
  assign next_tag = skid_tags[admit_ptr_r];

  // Classify the slots
  always_comb begin
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      slot_valid[cycle] = slot_r[cycle].valid;
      slot_phv[cycle]   = slot_r[cycle].valid & (slot_r[cycle].kind == SLOT_PHV);
      slot_reg[cycle]   = slot_r[cycle].valid & (slot_r[cycle].kind != SLOT_PHV);
    end
  end

  // Hold the access pending until its slot is issued
  assign ra_pending = i_ra_busy & ~ra_issued_r;
  assign ra_urgent = (ra_wait_r == RA_WAIT_LIMIT);

  // Admit into a free cycle 0, a handshake in this cycle counting as a waiting PHV
  assign phv_waiting = (waiting_r != '0) | accept;
  assign opportunity = i_advance & ~i_clearing & ~slot_r[CYC_ADMIT].valid;
  assign ra_admit = opportunity & ra_pending & (~phv_waiting | ra_urgent);
  assign phv_admit = opportunity & phv_waiting & ~ra_admit;

  // Build the admitted slot, from the input when no PHV waits in the skid
  always_comb begin
    new_slot = '0;
    if (phv_admit) begin
      new_slot.valid = 1'b1;
      new_slot.kind  = SLOT_PHV;
      if (waiting_r != '0) begin
        new_slot.bank  = next_tag.bank;
        new_slot.apply = next_tag.pass;
      end else begin
        new_slot.bank  = i_active_bank;
        new_slot.apply = in_pass;
      end
    end else if (ra_admit) begin
      new_slot.valid = 1'b1;
      new_slot.kind  = i_ra_write ? SLOT_REG_WRITE : SLOT_REG_READ;
    end
  end

  // Release the head as its slot leaves cycle 1
  assign pop = i_advance & slot_phv[CYC_KEY];

  // Step the skid and the ready
  always_comb begin
    level_nxt   = level_r + LEVEL_W'(accept) - LEVEL_W'(pop);
    waiting_nxt = waiting_r + LEVEL_W'(accept) - LEVEL_W'(phv_admit);
    ready_nxt   = i_enable & ~i_clearing & (level_nxt != SKID_FULL);
  end

  // Count PHVs admitted ahead of the pending access
  always_comb begin
    ra_issued_nxt = i_ra_busy & (ra_issued_r | ra_admit);
    ra_wait_nxt   = ra_wait_r;
    if (!ra_pending || ra_admit) begin
      ra_wait_nxt = '0;
    end else if (phv_admit) begin
      ra_wait_nxt = ra_wait_r + 1'b1;
    end
  end

  // Register the skid and access state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      wr_ptr_r    <= 1'b0;
      admit_ptr_r <= 1'b0;
      rd_ptr_r    <= 1'b0;
      level_r     <= '0;
      waiting_r   <= '0;
      ra_issued_r <= 1'b0;
      ra_wait_r   <= '0;
    end else begin
      ready_r     <= ready_nxt;
      wr_ptr_r    <= wr_ptr_r ^ accept;
      admit_ptr_r <= admit_ptr_r ^ phv_admit;
      rd_ptr_r    <= rd_ptr_r ^ pop;
      level_r     <= level_nxt;
      waiting_r   <= waiting_nxt;
      ra_issued_r <= ra_issued_nxt;
      ra_wait_r   <= ra_wait_nxt;
    end
  end

  // Shift the slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (i_advance) begin
      slot_r <= {slot_r[LAST_CYC-1:0], new_slot};
    end
  end

  // Copy the PHV forward every second cycle through its own clock gate
  for (genvar index = 0; index < NUM_COPIES; index++) begin : g_copy
    phv_entry_t copy_r;

    assign copy_load[index] = i_advance & slot_phv[2*index+1];

    gdp_clock_gate u_copy_gate (
        .i_clk        (i_clk),
        .i_enable     (copy_load[index]),
        .i_test_enable(i_test_enable),
        .o_gclk       (copy_clk[index])
    );

    if (index == 0) begin : g_from_head
      always_ff @(posedge copy_clk[index]) begin
        copy_r <= head;
      end
    end else begin : g_from_copy
      always_ff @(posedge copy_clk[index]) begin
        copy_r <= copies[index-1];
      end
    end

    assign copies[index] = copy_r;
  end

  // Mark the banks with a PHV in the skid or in a slot
  always_comb begin
    bank_busy = '0;
    for (int index = 0; index < SKID_DEPTH; index++) begin
      if (skid_full[index]) begin
        bank_busy[skid_tags[index].bank] = 1'b1;
      end
    end
    for (int cycle = 0; cycle <= LAST_CYC; cycle++) begin
      if (slot_phv[cycle]) begin
        bank_busy[slot_r[cycle].bank] = 1'b1;
      end
    end
  end

  // Drive the outputs
  assign o_phv_ready = phv_ready;
  assign o_slot = slot_r;
  assign o_key_phv = head.phv;
  assign o_sel_phv = copies[SEL_COPY].phv;
  assign o_carry_phv = copies[CARRY_COPY].phv;
  assign o_carry_meta = copies[CARRY_COPY].meta;
  // Count a PHV from its handshake, so that a CLEAR decoded in that cycle is refused
  assign o_busy = (level_r != '0) | (|slot_valid) | accept;
  assign o_bank_busy = bank_busy;

  // Count each PHV as it leaves cycle 0
  assign o_ev_phv_in = i_advance & slot_phv[CYC_ADMIT];
  assign o_ev_bypass = o_ev_phv_in & ~slot_r[CYC_ADMIT].apply;
  assign o_ev_input_error = o_ev_phv_in & head.meta.error;

  // Assertions
`ifndef SYNTHESIS
  logic [LEVEL_W-1:0] in_skid_admitted;

  assign in_skid_admitted = level_r - waiting_r;

  property p_slots_apart;
    @(posedge i_clk) disable iff (!i_rst_n) (slot_valid & (slot_valid >> 1)) == '0;
  endproperty

  property p_skid_bound;
    @(posedge i_clk) disable iff (!i_rst_n) level_r <= SKID_FULL;
  endproperty

  property p_waiting_bound;
    @(posedge i_clk) disable iff (!i_rst_n) waiting_r <= level_r && in_skid_admitted <= 1;
  endproperty

  property p_ready_low_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) level_r == SKID_FULL |-> !o_phv_ready;
  endproperty

  property p_skid_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> level_r != SKID_FULL;
  endproperty

  property p_admit_pointer;
    @(posedge i_clk) disable iff (!i_rst_n) admit_ptr_r == (rd_ptr_r ^ (in_skid_admitted != '0));
  endproperty

  property p_head_admitted;
    @(posedge i_clk) disable iff (!i_rst_n)
      (slot_phv[CYC_ADMIT] || slot_phv[CYC_KEY]) == (in_skid_admitted != '0);
  endproperty

  property p_admit_has_phv;
    @(posedge i_clk) disable iff (!i_rst_n) phv_admit |-> waiting_r != '0 || accept;
  endproperty

  property p_admit_gap;
    @(posedge i_clk) disable iff (!i_rst_n)
      phv_admit || ra_admit |-> i_advance && !i_clearing && !slot_r[CYC_ADMIT].valid;
  endproperty

  property p_stall_holds;
    @(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
        slot_r
    );
  endproperty

  property p_ra_once;
    @(posedge i_clk) disable iff (!i_rst_n) ra_admit |-> !ra_issued_r;
  endproperty

  property p_ra_single_slot;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(
        slot_reg
    ) <= 1;
  endproperty

  property p_ra_wait_bound;
    @(posedge i_clk) disable iff (!i_rst_n) ra_wait_r <= RA_WAIT_LIMIT;
  endproperty

  property p_reg_slot_fields;
    @(posedge i_clk) disable iff (!i_rst_n)
      slot_reg[CYC_ADMIT] |-> !slot_r[CYC_ADMIT].apply && !slot_r[CYC_ADMIT].bank;
  endproperty

  property p_test_enable_low;
    @(posedge i_clk) disable iff (!i_rst_n) !i_test_enable;
  endproperty

  a_slots_apart :
  assert property (p_slots_apart);
  a_skid_bound :
  assert property (p_skid_bound);
  a_waiting_bound :
  assert property (p_waiting_bound);
  a_ready_low_when_full :
  assert property (p_ready_low_when_full);
  a_skid_no_overflow :
  assert property (p_skid_no_overflow);
  a_admit_pointer :
  assert property (p_admit_pointer);
  a_head_admitted :
  assert property (p_head_admitted);
  a_admit_has_phv :
  assert property (p_admit_has_phv);
  a_admit_gap :
  assert property (p_admit_gap);
  a_stall_holds :
  assert property (p_stall_holds);
  a_ra_once :
  assert property (p_ra_once);
  a_ra_single_slot :
  assert property (p_ra_single_slot);
  a_ra_wait_bound :
  assert property (p_ra_wait_bound);
  a_reg_slot_fields :
  assert property (p_reg_slot_fields);
  a_test_enable_low :
  assume property (p_test_enable_low);
`endif

endmodule
