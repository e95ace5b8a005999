// Testbench transaction types

package gdp_tb_types_pkg;

  // Emit slot as software sees it in STAGE_SLOT
  typedef struct {
    bit [4:0] index;
    bit       push;
    bit       pop;
    bit [7:0] base;
    bit [6:0] len;
  } tb_slot_t;

  // Policy as software sees it in STAGE_POLICY
  typedef struct {
    bit [4:0] ip4a_slot;
    bit       ip4a_csum;
    bit       ip4a_len;
    bit [4:0] ip4b_slot;
    bit       ip4b_csum;
    bit       ip4b_len;
    bit [4:0] udp_slot;
    bit       udp_csum;
    bit       udp_len;
    bit [4:0] ph_slot;
    bit       ph_ipv6;
    bit       tunnel;
  } tb_policy_t;

  // One emit program
  class gdp_program;
    tb_slot_t   slots[32];
    tb_policy_t policy;

    // Start with every slot unused and no policy
    function new();
      foreach (slots[s]) begin
        slots[s] = '{index: 5'd0, push: 1'b1, pop: 1'b1, base: 8'd0, len: 7'd1};
      end
      policy = '{default: '0};
    endfunction

    function bit [31:0] slot_reg(int s);
      return {6'd0, slots[s].pop, slots[s].push, 3'd0, slots[s].index, 1'b0, slots[s].len,
              slots[s].base};
    endfunction

    function bit [31:0] policy_reg();
      return {1'b0, policy.tunnel, policy.ph_ipv6, policy.ph_slot, 1'b0, policy.udp_len,
              policy.udp_csum, policy.udp_slot, 1'b0, policy.ip4b_len, policy.ip4b_csum,
              policy.ip4b_slot, 1'b0, policy.ip4a_len, policy.ip4a_csum, policy.ip4a_slot};
    endfunction
  endclass

  // One packet as it enters the block: PHV, metadata and the original packet
  class gdp_txn;
    byte unsigned phv[224];
    bit [31:0]    bitmap;
    bit [3:0]     prog;
    bit [7:0]     offset;
    bit [15:0]    l4_csum;
    bit [15:0]    l4_sum;
    byte unsigned pkt[$];
    bit           in_tuser;
    string        action;
  endclass

endpackage
