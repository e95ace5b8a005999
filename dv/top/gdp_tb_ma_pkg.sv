// Match-action pipeline model

package gdp_tb_ma_pkg;
  import gdp_tb_types_pkg::*;

  // Header instances, one validity bit each
  localparam int unsigned HDR_ETH = 0;
  localparam int unsigned HDR_VLAN0 = 1;
  localparam int unsigned HDR_VLAN1 = 2;
  localparam int unsigned HDR_IPV4 = 3;
  localparam int unsigned HDR_IP4_OPT_A = 4;
  localparam int unsigned HDR_IP4_OPT_B = 5;
  localparam int unsigned HDR_IPV6 = 6;
  localparam int unsigned HDR_UDP = 7;
  localparam int unsigned HDR_TCP = 8;
  localparam int unsigned HDR_SHIM = 9;
  localparam int unsigned HDR_VXLAN = 10;
  localparam int unsigned HDR_IN_ETH = 11;
  localparam int unsigned HDR_IN_IPV4 = 12;
  localparam int unsigned HDR_IN_IPV6 = 13;
  localparam int unsigned HDR_IN_UDP = 14;
  localparam int unsigned HDR_IN_TCP = 15;
  localparam int unsigned HDR_TUN_ETH = 16;
  localparam int unsigned HDR_TUN_IPV4 = 17;
  localparam int unsigned HDR_TUN_UDP = 18;
  localparam int unsigned HDR_TUN_VXLAN = 19;
  localparam int unsigned NUM_HDRS = 20;

  // PHV byte ranges of the instances
  // The inner stack and the tunnel stack share bytes 130 to 211 because a packet
  // never holds both. Inner IPv4 and IPv6 share a range, as do inner UDP and TCP.
  localparam int unsigned HDR_BASE[NUM_HDRS] = '{
    0, 14, 18, 22, 42, 46, 54, 94, 102, 122,
    130, 138, 152, 152, 192, 192, 130, 144, 164, 172
  };
  localparam int unsigned HDR_LEN[NUM_HDRS] = '{
    14, 4, 4, 20, 4, 8, 40, 8, 20, 8,
    8, 14, 20, 40, 8, 20, 14, 20, 8, 8
  };

  // Program numbers
  localparam bit [3:0] PROG_FWD = 4'd0;
  localparam bit [3:0] PROG_TTL_DEC = 4'd1;
  localparam bit [3:0] PROG_IP_REWRITE = 4'd2;
  localparam bit [3:0] PROG_VLAN_PUSH = 4'd3;
  localparam bit [3:0] PROG_VLAN_POP = 4'd4;
  localparam bit [3:0] PROG_SHIM_PUSH = 4'd5;
  localparam bit [3:0] PROG_VLAN_PUSH_SHIM = 4'd6;
  localparam bit [3:0] PROG_SHIM_POP = 4'd7;
  localparam bit [3:0] PROG_VXLAN_ENCAP = 4'd8;
  localparam bit [3:0] PROG_VXLAN_ENCAP_ROUTED = 4'd9;
  localparam bit [3:0] PROG_VXLAN_DECAP = 4'd10;
  localparam bit [3:0] PROG_UDP6_FWD = 4'd11;
  localparam bit [3:0] PROG_UDP6_FWD_TUNNEL = 4'd12;

  // Protocol constants
  localparam bit [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam bit [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam bit [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam bit [15:0] ETHERTYPE_QINQ = 16'h88A8;
  localparam bit [7:0] PROTO_TCP = 8'd6;
  localparam bit [7:0] PROTO_UDP = 8'd17;
  localparam bit [15:0] PORT_VXLAN = 16'd4789;
  localparam bit [15:0] PORT_SHIM = 16'd18244;

  // Tunnel header values written by vxlan_encap
  localparam bit [47:0] TUN_MAC_DST = 48'h02_47_44_00_00_01;
  localparam bit [47:0] TUN_MAC_SRC = 48'h02_47_44_00_00_02;
  localparam bit [31:0] TUN_IP_SRC = 32'h0A_00_00_01;
  localparam bit [31:0] TUN_IP_DST = 32'h0A_00_00_02;
  localparam bit [7:0] TUN_TTL = 8'd64;
  localparam bit [15:0] TUN_UDP_SPORT = 16'd49152;

  // Shim body after the next-port field
  localparam bit [15:0] SHIM_LENGTH = 16'd8;
  localparam bit [31:0] SHIM_TAG = 32'h4744_5348;

  // Parse result of one packet
  class gdp_ma_parse;
    bit valid[NUM_HDRS];
    int start[NUM_HDRS];
    int vlan_count;
    int option_bytes;
    int l4_hdr;
    int offset;

    function new();
      foreach (valid[h]) begin
        valid[h] = 1'b0;
        start[h] = 0;
      end
      vlan_count = 0;
      option_bytes = 0;
      l4_hdr = -1;
      offset = 0;
    endfunction

    // Mark an instance as found at a byte position of the packet
    function void take(int unsigned hdr, int at);
      valid[hdr] = 1'b1;
      start[hdr] = at;
    endfunction
  endclass

  class gdp_ma_model;
    gdp_program progs[16];

    // Fill bytes of invalid instances with random data so stray bytes show up
    bit fill_junk = 1'b1;

    function new();
      foreach (progs[p]) progs[p] = new();
      build_programs();
    endfunction

    // Program construction

    local function void add_slot(gdp_program prog, ref int slot, input int unsigned hdr,
                                 input bit push = 1'b0, input bit pop = 1'b0);
      prog.slots[slot] = '{index: hdr[4:0], push: push, pop: pop, base: HDR_BASE[hdr][7:0],
                           len: HDR_LEN[hdr][6:0]};
      slot++;
    endfunction

    local function int slot_of(gdp_program prog, int unsigned hdr);
      foreach (prog.slots[s]) begin
        if (!(prog.slots[s].push && prog.slots[s].pop) && prog.slots[s].index == hdr[4:0]) begin
          return s;
        end
      end
      $fatal(1, "gdp_ma_model: instance %0d has no slot", hdr);
      return 0;
    endfunction

    // Add the outer stack, with the given push and pop flags on each instance
    local function void add_outer(gdp_program prog, ref int slot, input bit [NUM_HDRS-1:0] push,
                                  input bit [NUM_HDRS-1:0] pop, input bit with_ipv6 = 1'b1,
                                  input bit with_ipv4 = 1'b1, input bit with_tcp = 1'b1,
                                  input bit with_options = 1'b1);
      add_slot(prog, slot, HDR_ETH, push[HDR_ETH], pop[HDR_ETH]);
      add_slot(prog, slot, HDR_VLAN0, push[HDR_VLAN0], pop[HDR_VLAN0]);
      add_slot(prog, slot, HDR_VLAN1, push[HDR_VLAN1], pop[HDR_VLAN1]);
      if (with_ipv4) begin
        add_slot(prog, slot, HDR_IPV4, push[HDR_IPV4], pop[HDR_IPV4]);
        if (with_options) begin
          add_slot(prog, slot, HDR_IP4_OPT_A, push[HDR_IP4_OPT_A], pop[HDR_IP4_OPT_A]);
          add_slot(prog, slot, HDR_IP4_OPT_B, push[HDR_IP4_OPT_B], pop[HDR_IP4_OPT_B]);
        end
      end
      if (with_ipv6) add_slot(prog, slot, HDR_IPV6, push[HDR_IPV6], pop[HDR_IPV6]);
      add_slot(prog, slot, HDR_UDP, push[HDR_UDP], pop[HDR_UDP]);
      if (with_tcp) add_slot(prog, slot, HDR_TCP, push[HDR_TCP], pop[HDR_TCP]);
      add_slot(prog, slot, HDR_SHIM, push[HDR_SHIM], pop[HDR_SHIM]);
    endfunction

    local function void add_inner(gdp_program prog, ref int slot);
      add_slot(prog, slot, HDR_VXLAN);
      add_slot(prog, slot, HDR_IN_ETH);
      add_slot(prog, slot, HDR_IN_IPV4);
      add_slot(prog, slot, HDR_IN_IPV6);
      add_slot(prog, slot, HDR_IN_UDP);
      add_slot(prog, slot, HDR_IN_TCP);
    endfunction

    // Start a program with the outer stack and the inner stack behind it
    local function void add_stacks(gdp_program prog, bit [NUM_HDRS-1:0] push,
                                   bit [NUM_HDRS-1:0] pop);
      int slot = 0;
      add_outer(prog, slot, push, pop);
      add_inner(prog, slot);
    endfunction

    // Start a program with Ethernet, IPv4 and UDP, and name both fields of IPv4 and UDP
    local function void add_ipv4_udp(gdp_program prog, bit [NUM_HDRS-1:0] push,
                                     bit [NUM_HDRS-1:0] pop);
      int slot = 0;
      add_outer(prog, slot, push, pop, 1'b0, 1'b1, 1'b0, 1'b0);
      name_ip4a(prog, 1'b1, 1'b1, HDR_IPV4);
      name_udp(prog, 1'b1, 1'b1, HDR_UDP, HDR_IPV4, 1'b0, 1'b0);
    endfunction

    local function bit [NUM_HDRS-1:0] only(int unsigned hdr);
      return NUM_HDRS'(1) << hdr;
    endfunction

    local function void name_ip4a(gdp_program prog, bit csum, bit len, int unsigned hdr);
      prog.policy.ip4a_slot = 5'(slot_of(prog, hdr));
      prog.policy.ip4a_csum = csum;
      prog.policy.ip4a_len = len;
    endfunction

    local function void name_udp(gdp_program prog, bit csum, bit len, int unsigned udp_hdr,
                                 int unsigned ph_hdr, bit ipv6, bit tunnel);
      prog.policy.udp_slot = 5'(slot_of(prog, udp_hdr));
      prog.policy.udp_csum = csum;
      prog.policy.udp_len = len;
      prog.policy.ph_slot = 5'(slot_of(prog, ph_hdr));
      prog.policy.ph_ipv6 = ipv6;
      prog.policy.tunnel = tunnel;
    endfunction

    local function void build_programs();
      bit [NUM_HDRS-1:0] none = '0;
      int slot;

      // Plain forwarding and TTL decrement
      add_stacks(progs[PROG_FWD], none, none);
      add_stacks(progs[PROG_TTL_DEC], none, none);
      name_ip4a(progs[PROG_TTL_DEC], 1'b1, 1'b0, HDR_IPV4);

      // IPv4 address rewrite
      add_ipv4_udp(progs[PROG_IP_REWRITE], none, none);

      // VLAN push and pop, with the IPv4 length named to show tags do not count
      add_stacks(progs[PROG_VLAN_PUSH], only(HDR_VLAN1), none);
      name_ip4a(progs[PROG_VLAN_PUSH], 1'b0, 1'b1, HDR_IPV4);
      add_stacks(progs[PROG_VLAN_POP], none, only(HDR_VLAN0));
      name_ip4a(progs[PROG_VLAN_POP], 1'b0, 1'b1, HDR_IPV4);

      // Shim push and pop after UDP
      add_ipv4_udp(progs[PROG_SHIM_PUSH], only(HDR_SHIM), none);
      add_ipv4_udp(progs[PROG_VLAN_PUSH_SHIM], only(HDR_SHIM) | only(HDR_VLAN1), none);
      add_ipv4_udp(progs[PROG_SHIM_POP], none, only(HDR_SHIM));

      // VXLAN encapsulation, the model writes both outer lengths
      foreach (progs[p]) begin
        bit [3:0] number = 4'(p);
        if (number == PROG_VXLAN_ENCAP || number == PROG_VXLAN_ENCAP_ROUTED) begin
          slot = 0;
          add_slot(progs[p], slot, HDR_TUN_ETH, 1'b1);
          add_slot(progs[p], slot, HDR_TUN_IPV4, 1'b1);
          add_slot(progs[p], slot, HDR_TUN_UDP, 1'b1);
          add_slot(progs[p], slot, HDR_TUN_VXLAN, 1'b1);
          add_outer(progs[p], slot, none, none);
          name_ip4a(progs[p], 1'b1, 1'b0, HDR_TUN_IPV4);
          name_udp(progs[p], 1'b1, 1'b0, HDR_TUN_UDP, HDR_TUN_IPV4, 1'b0, 1'b0);
        end
      end
      progs[PROG_VXLAN_ENCAP_ROUTED].policy.ip4b_slot = 5'(slot_of(progs[PROG_VXLAN_ENCAP_ROUTED],
                                                                   HDR_IPV4));
      progs[PROG_VXLAN_ENCAP_ROUTED].policy.ip4b_csum = 1'b1;

      // VXLAN decapsulation pops the whole outer stack
      slot = 0;
      add_outer(progs[PROG_VXLAN_DECAP], slot, none, '1, 1'b1, 1'b1, 1'b0, 1'b1);
      add_inner(progs[PROG_VXLAN_DECAP], slot);
      progs[PROG_VXLAN_DECAP].slots[slot_of(progs[PROG_VXLAN_DECAP], HDR_VXLAN)].pop = 1'b1;

      // IPv6 UDP forwarding with the checksum rebuilt, tunnel bit clear and set
      foreach (progs[p]) begin
        bit [3:0] number = 4'(p);
        if (number == PROG_UDP6_FWD || number == PROG_UDP6_FWD_TUNNEL) begin
          slot = 0;
          add_outer(progs[p], slot, none, none, 1'b1, 1'b0, 1'b0, 1'b0);
          name_udp(progs[p], 1'b1, 1'b0, HDR_UDP, HDR_IPV6, 1'b1, number == PROG_UDP6_FWD_TUNNEL);
        end
      end
    endfunction

    // Byte helpers

    local function bit [15:0] get16(const ref byte unsigned bytes[$], input int at);
      return {bytes[at], bytes[at+1]};
    endfunction

    local function bit [15:0] phv16(gdp_txn txn, int at);
      return {txn.phv[at], txn.phv[at+1]};
    endfunction

    local function void put16(gdp_txn txn, int at, bit [15:0] value);
      txn.phv[at] = value[15:8];
      txn.phv[at+1] = value[7:0];
    endfunction

    local function void put32(gdp_txn txn, int at, bit [31:0] value);
      put16(txn, at, value[31:16]);
      put16(txn, at + 2, value[15:0]);
    endfunction

    local function bit [15:0] fold(bit [31:0] sum);
      while (sum[31:16] != 0) sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
      return sum[15:0];
    endfunction

    // Parser

    function gdp_ma_parse parse(const ref byte unsigned pkt[$]);
      gdp_ma_parse result = new();
      int length = pkt.size();
      int pos = 0;
      int ihl;
      bit [15:0] ethertype;
      bit [7:0] proto;
      bit have_l4 = 1'b0;
      bit [15:0] fragment;

      if (length < HDR_LEN[HDR_ETH]) return result;
      result.take(HDR_ETH, 0);
      ethertype = get16(pkt, 12);
      pos = 14;

      // Walk up to two VLAN tags
      while ((ethertype == ETHERTYPE_VLAN || ethertype == ETHERTYPE_QINQ) &&
             result.vlan_count < 2 && pos + 4 <= length) begin
        int unsigned hdr = (result.vlan_count == 0) ? HDR_VLAN0 : HDR_VLAN1;
        result.take(hdr, pos);
        ethertype = get16(pkt, pos + 2);
        pos += 4;
        result.vlan_count++;
      end

      // Take IPv4 with up to 12 option bytes, or IPv6 without extension headers
      if (ethertype == ETHERTYPE_IPV4 && pos + 20 <= length && pkt[pos][7:4] == 4) begin
        ihl = int'(pkt[pos][3:0]);
        if (ihl >= 5 && ihl <= 8 && pos + 4 * ihl <= length) begin
          result.take(HDR_IPV4, pos);
          result.option_bytes = 4 * ihl - 20;
          if (result.option_bytes == 4 || result.option_bytes == 12) begin
            result.take(HDR_IP4_OPT_A, pos + 20);
          end
          if (result.option_bytes >= 8) begin
            result.take(HDR_IP4_OPT_B, pos + 20 + (result.option_bytes == 12 ? 4 : 0));
          end
          proto = pkt[pos+9];
          fragment = get16(pkt, pos + 6);
          have_l4 = (fragment & 16'h3FFF) == 0;
          pos += 4 * ihl;
        end
      end else begin
        have_l4 = take_ipv6(pkt, result, HDR_IPV6, ethertype, pos, proto);
      end

      // Outer L4, then VXLAN or the shim behind UDP
      if (have_l4 && proto == PROTO_UDP && pos + 8 <= length) begin
        bit [15:0] dport = get16(pkt, pos + 2);
        result.take(HDR_UDP, pos);
        result.l4_hdr = HDR_UDP;
        pos += 8;
        if (dport == PORT_VXLAN && pos + 8 <= length) begin
          result.take(HDR_VXLAN, pos);
          pos += 8;
          parse_inner(pkt, result, pos);
        end else if (dport == PORT_SHIM && pos + 8 <= length) begin
          result.take(HDR_SHIM, pos);
          pos += 8;
        end
      end else if (have_l4 && proto == PROTO_TCP && pos + 20 <= length) begin
        // TCP options stay in the payload
        result.take(HDR_TCP, pos);
        result.l4_hdr = HDR_TCP;
        pos += 20;
      end

      result.offset = pos;
      return result;
    endfunction

    // Take an IPv6 header without extension headers, and tell whether there was one
    local function bit take_ipv6(const ref byte unsigned pkt[$], input gdp_ma_parse result,
                                 input int unsigned hdr, input bit [15:0] ethertype, ref int pos,
                                 ref bit [7:0] proto);
      if (ethertype != ETHERTYPE_IPV6 || pos + 40 > pkt.size() || pkt[pos][7:4] != 6) return 1'b0;
      result.take(hdr, pos);
      proto = pkt[pos+6];
      pos += 40;
      return 1'b1;
    endfunction

    // Inner Ethernet, IPv4 without options or IPv6, and UDP or TCP
    local function void parse_inner(const ref byte unsigned pkt[$], input gdp_ma_parse result,
                                    ref int pos);
      int length = pkt.size();
      bit [15:0] ethertype;
      bit [7:0] proto;
      bit have_l4 = 1'b0;

      if (pos + 14 > length) return;
      result.take(HDR_IN_ETH, pos);
      ethertype = get16(pkt, pos + 12);
      pos += 14;

      if (ethertype == ETHERTYPE_IPV4 && pos + 20 <= length && pkt[pos] == 8'h45) begin
        result.take(HDR_IN_IPV4, pos);
        proto = pkt[pos+9];
        have_l4 = (get16(pkt, pos + 6) & 16'h3FFF) == 0;
        pos += 20;
      end else begin
        have_l4 = take_ipv6(pkt, result, HDR_IN_IPV6, ethertype, pos, proto);
      end

      if (have_l4 && proto == PROTO_UDP && pos + 8 <= length) begin
        result.take(HDR_IN_UDP, pos);
        pos += 8;
      end else if (have_l4 && proto == PROTO_TCP && pos + 20 <= length) begin
        result.take(HDR_IN_TCP, pos);
        pos += 20;
      end
    endfunction

    // Checksum metadata of the outermost L4 header

    local function void set_l4_meta(gdp_txn txn, gdp_ma_parse result);
      bit [31:0] sum = 0;
      int l4_start;
      int csum_at;
      bit [15:0] l4_length;

      txn.l4_csum = 16'h0000;
      txn.l4_sum = 16'h0000;
      if (result.l4_hdr < 0) return;
      l4_start = result.start[result.l4_hdr];

      // Add the pseudo-header of the packet's own L4 protocol
      if (result.valid[HDR_IPV4]) begin
        int ip = result.start[HDR_IPV4];
        for (int w = 12; w < 20; w += 2) sum += 32'(get16(txn.pkt, ip + w));
        l4_length = get16(txn.pkt, ip + 2) - 16'(4 * int'(txn.pkt[ip][3:0]));
      end else begin
        int ip = result.start[HDR_IPV6];
        for (int w = 8; w < 40; w += 2) sum += 32'(get16(txn.pkt, ip + w));
        l4_length = get16(txn.pkt, ip + 4);
      end

      if (result.l4_hdr == HDR_UDP) begin
        csum_at = l4_start + 6;
        l4_length = get16(txn.pkt, l4_start + 4);
        sum += 32'(PROTO_UDP);
        txn.l4_csum = get16(txn.pkt, csum_at);
      end else begin
        csum_at = l4_start + 16;
        sum += 32'(PROTO_TCP);
        txn.l4_csum = get16(txn.pkt, csum_at);
        if (txn.l4_csum == 16'h0000) txn.l4_csum = 16'hFFFF;
      end
      sum += 32'(l4_length);

      // Add the covered bytes with the checksum field as zero
      for (int at = l4_start; at < result.offset; at += 2) begin
        if (at != csum_at) sum += 32'(get16(txn.pkt, at));
      end
      txn.l4_sum = fold(sum);
    endfunction

    // IPv4 header checksum over the base header and its options, for the
    // cases where the model updates it itself
    local function void refresh_ipv4_checksum(gdp_txn txn, gdp_ma_parse result);
      bit [31:0] sum = 0;
      int base = HDR_BASE[HDR_IPV4];

      put16(txn, base + 10, 16'h0000);
      for (int w = 0; w < 20; w += 2) sum += 32'(phv16(txn, base + w));
      foreach (result.valid[h]) begin
        if ((h == HDR_IP4_OPT_A || h == HDR_IP4_OPT_B) && result.valid[h]) begin
          for (int w = 0; w < HDR_LEN[h]; w += 2) sum += 32'(phv16(txn, HDR_BASE[h] + w));
        end
      end
      put16(txn, base + 10, ~fold(sum));
    endfunction

    // Action helpers

    local function void require(bit condition, string action, string reason);
      if (!condition) $fatal(1, "gdp_ma_model: action '%s' does not apply, %s", action, reason);
    endfunction

    local function void split(string text, ref string words[$]);
      string word = "";
      words.delete();
      for (int i = 0; i < text.len(); i++) begin
        byte character = text.getc(i);
        if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(character)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    local function int unsigned number_arg(string words[$], int position, string action,
                                           int unsigned limit);
      int unsigned value;
      require(words.size() > position, action, "argument missing");
      require($sscanf(words[position], "%d", value) == 1 && value <= limit, action,
              "argument out of range");
      return value;
    endfunction

    local function bit [31:0] address_arg(string words[$], int position, string action);
      int unsigned octet[4];
      require(words.size() > position, action, "address missing");
      require($sscanf(words[position], "%d.%d.%d.%d", octet[0], octet[1], octet[2],
                      octet[3]) == 4, action, "address malformed");
      foreach (octet[i]) require(octet[i] < 256, action, "address malformed");
      return {octet[0][7:0], octet[1][7:0], octet[2][7:0], octet[3][7:0]};
    endfunction

    local function void decrement_hops(gdp_txn txn, gdp_ma_parse result, string action,
                                       ref bit model_checksum);
      model_checksum = 1'b0;
      if (result.valid[HDR_IPV4]) begin
        int at = HDR_BASE[HDR_IPV4] + 8;
        require(txn.phv[at] > 1, action, "TTL is 1 or less");
        txn.phv[at]--;
        if (result.option_bytes > 0) begin
          refresh_ipv4_checksum(txn, result);
          model_checksum = 1'b1;
        end
      end else begin
        int at = HDR_BASE[HDR_IPV6] + 7;
        require(result.valid[HDR_IPV6], action, "no IP header");
        require(txn.phv[at] > 1, action, "hop limit is 1 or less");
        txn.phv[at]--;
      end
    endfunction

    local function void push_vlan(gdp_txn txn, gdp_ma_parse result, int unsigned vid,
                                  string action);
      int previous_type_at;
      int base = HDR_BASE[HDR_VLAN1];

      require(result.vlan_count < 2, action, "two tags already");
      previous_type_at = result.vlan_count == 0 ? HDR_BASE[HDR_ETH] + 12 : HDR_BASE[HDR_VLAN0] + 2;

      // Insert the new tag innermost, so it lands in the second tag instance
      put16(txn, base, 16'(vid));
      put16(txn, base + 2, phv16(txn, previous_type_at));
      put16(txn, previous_type_at, ETHERTYPE_VLAN);
    endfunction

    local function void push_shim(gdp_txn txn, gdp_ma_parse result, string action);
      int udp = HDR_BASE[HDR_UDP];
      int shim = HDR_BASE[HDR_SHIM];

      require(result.valid[HDR_IPV4] && result.option_bytes == 0, action,
              "needs IPv4 without options");
      require(result.valid[HDR_UDP] && !result.valid[HDR_VXLAN] && !result.valid[HDR_SHIM],
              action, "needs plain UDP");
      put16(txn, shim, phv16(txn, udp + 2));
      put16(txn, shim + 2, SHIM_LENGTH);
      put32(txn, shim + 4, SHIM_TAG);
      put16(txn, udp + 2, PORT_SHIM);
    endfunction

    local function void write_tunnel(gdp_txn txn, gdp_ma_parse result, int unsigned vni,
                                     string action);
      int eth = HDR_BASE[HDR_TUN_ETH];
      int ip = HDR_BASE[HDR_TUN_IPV4];
      int udp = HDR_BASE[HDR_TUN_UDP];
      int vxlan = HDR_BASE[HDR_TUN_VXLAN];
      int inner_length = txn.pkt.size();

      require(!result.valid[HDR_VXLAN], action, "already encapsulated");
      require(result.l4_hdr >= 0, action, "needs UDP or TCP");

      // Outer Ethernet
      put16(txn, eth, TUN_MAC_DST[47:32]);
      put32(txn, eth + 2, TUN_MAC_DST[31:0]);
      put16(txn, eth + 6, TUN_MAC_SRC[47:32]);
      put32(txn, eth + 8, TUN_MAC_SRC[31:0]);
      put16(txn, eth + 12, ETHERTYPE_IPV4);

      // Outer IPv4, checksum left to the block
      put16(txn, ip, 16'h4500);
      put16(txn, ip + 2, 16'(20 + 8 + 8 + inner_length));
      put32(txn, ip + 4, 32'h0);
      put16(txn, ip + 8, {TUN_TTL, PROTO_UDP});
      put16(txn, ip + 10, 16'h0000);
      put32(txn, ip + 12, TUN_IP_SRC);
      put32(txn, ip + 16, TUN_IP_DST);

      // Outer UDP, checksum left to the block
      put16(txn, udp, TUN_UDP_SPORT);
      put16(txn, udp + 2, PORT_VXLAN);
      put16(txn, udp + 4, 16'(8 + 8 + inner_length));
      put16(txn, udp + 6, 16'h0000);

      // VXLAN with the I flag
      put32(txn, vxlan, 32'h0800_0000);
      put32(txn, vxlan + 4, {vni[23:0], 8'h00});
    endfunction

    // Build one PHV from a packet and an action

    function gdp_txn build(byte unsigned pkt[$], string action);
      gdp_txn txn = new();
      gdp_ma_parse result;
      string words[$];
      string name;
      bit model_checksum;

      txn.pkt = pkt;
      txn.action = action;
      txn.in_tuser = 1'b0;
      result = parse(txn.pkt);

      // Place the parsed headers
      foreach (txn.phv[b]) txn.phv[b] = fill_junk ? 8'($urandom) : 8'h00;
      txn.bitmap = '0;
      foreach (result.valid[h]) begin
        if (result.valid[h]) begin
          txn.bitmap[h] = 1'b1;
          for (int i = 0; i < HDR_LEN[h]; i++) txn.phv[HDR_BASE[h] + i] = pkt[result.start[h] + i];
        end
      end
      txn.offset = 8'(result.offset);
      set_l4_meta(txn, result);

      // Apply the action
      split(action, words);
      require(words.size() > 0, action, "empty action");
      name = words[0];
      case (name)
        "fwd": begin
          txn.prog = PROG_FWD;
        end

        "ttl_dec": begin
          decrement_hops(txn, result, action, model_checksum);
          txn.prog = model_checksum ? PROG_FWD : PROG_TTL_DEC;
        end

        "ip_rewrite": begin
          require(result.valid[HDR_IPV4] && result.option_bytes == 0, action,
                  "needs IPv4 without options");
          require(result.valid[HDR_UDP] && !result.valid[HDR_VXLAN], action, "needs plain UDP");
          put32(txn, HDR_BASE[HDR_IPV4] + 12, address_arg(words, 1, action));
          put32(txn, HDR_BASE[HDR_IPV4] + 16, address_arg(words, 2, action));
          txn.prog = PROG_IP_REWRITE;
        end

        "vlan_push": begin
          push_vlan(txn, result, number_arg(words, 1, action, 4095), action);
          txn.prog = PROG_VLAN_PUSH;
        end

        "vlan_pop": begin
          require(result.vlan_count > 0, action, "no tag");
          put16(txn, HDR_BASE[HDR_ETH] + 12, phv16(txn, HDR_BASE[HDR_VLAN0] + 2));
          txn.prog = PROG_VLAN_POP;
        end

        "shim_push": begin
          push_shim(txn, result, action);
          txn.prog = PROG_SHIM_PUSH;
        end

        "vlan_push_shim": begin
          push_shim(txn, result, action);
          push_vlan(txn, result, number_arg(words, 1, action, 4095), action);
          txn.prog = PROG_VLAN_PUSH_SHIM;
        end

        "shim_pop": begin
          require(result.valid[HDR_SHIM], action, "no shim");
          require(result.option_bytes == 0, action, "needs IPv4 without options");
          put16(txn, HDR_BASE[HDR_UDP] + 2, phv16(txn, HDR_BASE[HDR_SHIM]));
          txn.prog = PROG_SHIM_POP;
        end

        "vxlan_encap": begin
          write_tunnel(txn, result, number_arg(words, 1, action, 32'h00FF_FFFF), action);
          txn.prog = PROG_VXLAN_ENCAP;
        end

        "vxlan_encap_routed": begin
          write_tunnel(txn, result, number_arg(words, 1, action, 32'h00FF_FFFF), action);
          decrement_hops(txn, result, action, model_checksum);
          txn.prog = model_checksum ? PROG_VXLAN_ENCAP : PROG_VXLAN_ENCAP_ROUTED;
        end

        "vxlan_decap": begin
          require(result.valid[HDR_VXLAN], action, "not encapsulated");
          txn.prog = PROG_VXLAN_DECAP;
        end

        "udp6_fwd", "udp6_fwd_tunnel": begin
          require(result.valid[HDR_IPV6] && result.valid[HDR_UDP] && !result.valid[HDR_VXLAN],
                  action, "needs plain IPv6 UDP");
          txn.prog = name == "udp6_fwd" ? PROG_UDP6_FWD : PROG_UDP6_FWD_TUNNEL;
        end

        default: $fatal(1, "gdp_ma_model: unknown action '%s'", action);
      endcase
      return txn;
    endfunction
  endclass

endpackage
