// Register file observer

module gdp_apb_regs_track
  import gdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB as the block sees it
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic                  i_pready,
    input logic                  i_pslverr,

    // Entry that a READBACK loads
    input prog_t i_rb_prog,

    // Staged slot to follow, its staged value and the word written to the table
    input logic    [SLOT_W-1:0] i_slot,
    input logic    [      21:0] i_stage_slot,
    input policy_t              i_stage_policy,
    input prog_t                i_wr_prog,

    output logic [1:0] o_wait,
    output logic       o_bank,
    output logic       o_swap,
    output logic       o_commit_end,
    output logic       o_rules_ok,
    output logic       o_slot_ok,
    output logic       o_policy_ok,
    output logic       o_word_ok
);

  localparam logic [APB_ADDR_W-3:0] REG_SWAP = 10'h003;
  localparam logic [APB_ADDR_W-3:0] REG_COMMIT = 10'h010;
  localparam logic [APB_ADDR_W-3:0] REG_READBACK = 10'h011;
  localparam logic [APB_ADDR_W-3:0] REG_STAGE_SLOT = 10'h040;
  localparam logic [APB_ADDR_W-3:0] REG_STAGE_POLICY = 10'h060;
  localparam logic [8:0] PHV_END = 9'(PHV_BYTES);

  logic                     access;
  logic                     done;
  logic                     write_done;
  logic    [APB_ADDR_W-3:0] reg_index;
  logic                     slot_write;
  logic                     policy_write;
  logic                     readback_load;
  logic    [           1:0] wait_r;
  logic                     bank_r;
  logic    [           7:0] base_r;
  logic    [           6:0] len_r;
  logic    [           4:0] index_r;
  logic                     push_r;
  logic                     pop_r;
  policy_t                  policy_r;
  logic                     used;
  logic    [           8:0] extent;
  logic                     ip4a_named;
  logic                     ip4b_named;
  logic                     udp_named;
  logic                     ipv4_shape;
  logic                     rule_1;
  logic                     rule_2;
  logic                     rule_3;
  logic                     rule_4;
  logic                     rule_5;
  slot_t                    written;

  // Decode the completed transfers
  assign access = i_psel & i_penable;
  assign done = access & i_pready;
  assign write_done = done & i_pwrite;
  assign reg_index = i_paddr[APB_ADDR_W-1:2];
  assign o_swap = write_done & (reg_index == REG_SWAP) & i_pstrb[0] & i_pwdata[0];
  assign slot_write = write_done & (reg_index == (REG_STAGE_SLOT | 10'(i_slot)));
  assign policy_write = write_done & (reg_index == REG_STAGE_POLICY);
  assign readback_load = write_done & (reg_index == REG_READBACK) & i_pstrb[0] & ~i_pslverr;

  // Count the access cycles that wait, and flip the bank at the end of a SWAP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      bank_r <= 1'b0;
    end else begin
      wait_r <= (access & ~i_pready) ? wait_r + 1'b1 : '0;
      bank_r <= bank_r ^ o_swap;
    end
  end

  // Stage the followed slot and the policy from the writes and the readback
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r   <= '0;
      len_r    <= '0;
      index_r  <= '0;
      push_r   <= 1'b0;
      pop_r    <= 1'b0;
      policy_r <= '0;
    end else if (readback_load) begin
      base_r   <= i_rb_prog.slots[i_slot].base;
      len_r    <= {1'b0, i_rb_prog.slots[i_slot].len_m1} + 7'd1;
      index_r  <= i_rb_prog.slots[i_slot].index;
      push_r   <= i_rb_prog.slots[i_slot].push;
      pop_r    <= i_rb_prog.slots[i_slot].pop;
      policy_r <= i_rb_prog.policy;
    end else begin
      if (slot_write && i_pstrb[0]) begin
        base_r <= i_pwdata[7:0];
      end
      if (slot_write && i_pstrb[1]) begin
        len_r <= i_pwdata[14:8];
      end
      if (slot_write && i_pstrb[2]) begin
        index_r <= i_pwdata[20:16];
      end
      if (slot_write && i_pstrb[3]) begin
        push_r <= i_pwdata[24];
        pop_r  <= i_pwdata[25];
      end
      if (policy_write && i_pstrb[0]) begin
        policy_r.ip4a_slot <= i_pwdata[4:0];
        policy_r.ip4a_csum <= i_pwdata[5];
        policy_r.ip4a_len  <= i_pwdata[6];
      end
      if (policy_write && i_pstrb[1]) begin
        policy_r.ip4b_slot <= i_pwdata[12:8];
        policy_r.ip4b_csum <= i_pwdata[13];
        policy_r.ip4b_len  <= i_pwdata[14];
      end
      if (policy_write && i_pstrb[2]) begin
        policy_r.udp_slot <= i_pwdata[20:16];
        policy_r.udp_csum <= i_pwdata[21];
        policy_r.udp_len  <= i_pwdata[22];
      end
      if (policy_write && i_pstrb[3]) begin
        policy_r.ph_slot <= i_pwdata[28:24];
        policy_r.ph_ipv6 <= i_pwdata[29];
        policy_r.tunnel  <= i_pwdata[30];
      end
    end
  end

  // Apply the commit rules to the followed slot
  assign used = ~(push_r & pop_r);
  assign extent = {1'b0, base_r} + {2'b0, len_r};
  assign ip4a_named = policy_r.ip4a_csum | policy_r.ip4a_len;
  assign ip4b_named = policy_r.ip4b_csum | policy_r.ip4b_len;
  assign udp_named = policy_r.udp_csum | policy_r.udp_len;
  assign ipv4_shape = used & ~base_r[0] & (len_r[1:0] == 2'd0) & (len_r >= 7'd20) & (len_r <= 7'd60);

  assign rule_1 = ~used | ((len_r >= 7'd1) & (len_r <= 7'd64) & (extent <= PHV_END));
  assign rule_2 = (~(ip4a_named & (policy_r.ip4a_slot == i_slot)) | ipv4_shape)
                & (~(ip4b_named & (policy_r.ip4b_slot == i_slot)) | ipv4_shape);
  assign rule_3 = (~(udp_named & (policy_r.udp_slot == i_slot)) | (used & (len_r >= 7'd8)))
                & (~(udp_named & used & (i_slot >= policy_r.udp_slot)) | (~base_r[0] & ~len_r[0]));
  assign rule_4 = ~(policy_r.udp_csum & (policy_r.ph_slot == i_slot))
                | (used & ~base_r[0] & (len_r >= (policy_r.ph_ipv6 ? 7'd40 : 7'd20)));
  assign rule_5 = ~(ip4a_named & ip4b_named & (policy_r.ip4a_slot == policy_r.ip4b_slot))
                & ~(udp_named & ip4a_named & (policy_r.ip4a_slot == policy_r.udp_slot))
                & ~(udp_named & ip4b_named & (policy_r.ip4b_slot == policy_r.udp_slot));

  // Compare the followed slot with the staging buffer and the table write
  assign written = i_wr_prog.slots[i_slot];

  assign o_wait = wait_r;
  assign o_bank = bank_r;
  assign o_commit_end = access & i_pwrite & (reg_index == REG_COMMIT) & i_pstrb[0]
                      & (wait_r == 2'd1);
  assign o_rules_ok = rule_1 & rule_2 & rule_3 & rule_4 & rule_5;
  assign o_slot_ok = (i_stage_slot == {pop_r, push_r, index_r, len_r, base_r});
  assign o_policy_ok = (i_stage_policy == policy_r);
  assign o_word_ok = (i_wr_prog.policy == policy_r) & (written.base == base_r)
                   & (written.len_m1 == 6'(len_r - 7'd1)) & (written.index == index_r)
                   & (written.push == push_r) & (written.pop == pop_r);

endmodule
