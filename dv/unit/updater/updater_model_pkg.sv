// Field updater reference model

package updater_model_pkg;

  localparam int PHV_SIZE = 224;
  localparam int SLOT_COUNT = 32;
  localparam int IP4A = 0;
  localparam int IP4B = 1;

  // Fold a plain integer sum into a 16-bit ones-complement sum
  function automatic bit [15:0] fold(input longint unsigned total);
    while (total > 64'hFFFF) begin
      total = (total & 64'hFFFF) + (total >> 16);
    end
    return 16'(total);
  endfunction

  // One packet as the updater sees it, with the values the specification predicts
  class updater_case;
    string name;

    // Inputs
    byte unsigned phv[PHV_SIZE];
    bit [31:0] bitmap;
    bit prog_ok;
    bit [15:0] l4_csum;
    bit [15:0] l4_sum;
    int base[SLOT_COUNT];
    int len[SLOT_COUNT];
    int index[SLOT_COUNT];
    bit push[SLOT_COUNT];
    bit pop[SLOT_COUNT];
    int ip4_slot[2];
    bit ip4_csum[2];
    bit ip4_len[2];
    int udp_slot;
    bit udp_csum;
    bit udp_len;
    int ph_slot;
    bit ph_ipv6;
    bit tunnel;

    // Predictions
    bit [31:0] emitted;
    int growth_ip4[2];
    int growth_udp;
    byte unsigned phv_out[PHV_SIZE];
    bit update_ip4_len[2];
    bit update_ip4_csum[2];
    bit update_udp_len;
    bit update_udp_csum;
    bit udp_zero;
    bit len_wrap;
    bit wrap_over;
    bit wrap_under;
    bit computed_zero;
    bit [15:0] covered_sum;
    bit [15:0] udp_csum_value;
    string model_error;

    function new(string case_name);
      name = case_name;
      clear();
    endfunction

    // Start from random PHV bytes, every slot unused and no policy
    function void clear();
      foreach (phv[b]) phv[b] = 8'($urandom);
      bitmap  = '0;
      prog_ok = 1'b1;
      l4_csum = 16'($urandom);
      l4_sum  = 16'($urandom);
      for (int s = 0; s < SLOT_COUNT; s++) begin
        base[s]  = 0;
        len[s]   = 1;
        index[s] = 0;
        push[s]  = 1'b1;
        pop[s]   = 1'b1;
      end
      ip4_slot = '{0, 1};
      ip4_csum = '{0, 0};
      ip4_len = '{0, 0};
      udp_slot = 0;
      udp_csum = 1'b0;
      udp_len = 1'b0;
      ph_slot = 0;
      ph_ipv6 = 1'b0;
      tunnel = 1'b0;
      model_error = "";
    endfunction

    // Place a header that is valid in the bitmap through its own index
    function void set_slot(int s, int slot_base, int slot_len, int slot_index = -1);
      base[s] = slot_base;
      len[s] = slot_len;
      index[s] = (slot_index < 0) ? s : slot_index;
      push[s] = 1'b0;
      pop[s] = 1'b0;
      bitmap[index[s]] = 1'b1;
    endfunction

    // Place a header that the program pushes, so its index is clear in the bitmap
    function void push_slot(int s, int slot_base, int slot_len, int slot_index);
      set_slot(s, slot_base, slot_len, slot_index);
      bitmap[slot_index] = 1'b0;
      push[s] = 1'b1;
    endfunction

    // Place a header that the program pops
    function void pop_slot(int s, int slot_base, int slot_len, int slot_index);
      set_slot(s, slot_base, slot_len, slot_index);
      pop[s] = 1'b1;
    endfunction

    function bit [15:0] get_word(ref byte unsigned bytes[PHV_SIZE], input int b);
      return {bytes[b], bytes[b+1]};
    endfunction

    function void set_word(ref byte unsigned bytes[PHV_SIZE], input int b, input bit [15:0] value);
      bytes[b]   = value[15:8];
      bytes[b+1] = value[7:0];
    endfunction

    function bit is_pushed(int s);
      return push[s] && !pop[s] && !bitmap[index[s]];
    endfunction

    function bit is_popped(int s);
      return pop[s] && !push[s] && bitmap[index[s]];
    endfunction

    function int growth_behind(int slot);
      int total = 0;
      for (int t = slot + 1; t < SLOT_COUNT; t++) begin
        if (is_pushed(t)) total += len[t];
        if (is_popped(t)) total -= len[t];
      end
      return total;
    endfunction

    // Add growth to a length field and note a wrap
    function void update_length(int position, int growth);
      int exact;
      exact = int'(get_word(phv_out, position)) + growth;
      if (exact < 0) wrap_under = 1'b1;
      if (exact > 65535) wrap_over = 1'b1;
      len_wrap = wrap_under || wrap_over;
      set_word(phv_out, position, 16'(exact));
    endfunction

    // Sum the words of a byte range of the updated PHV
    function longint unsigned range_total(int first, int count);
      longint unsigned total = 0;
      for (int b = first; b < first + count; b += 2) total += 64'(get_word(phv_out, b));
      return total;
    endfunction

    // Apply the field updates to a copy of the PHV
    function void predict();
      byte unsigned covered[$];
      longint unsigned total;
      bit [15:0] computed;
      bit [15:0] inverse_csum;
      bit [15:0] inverse_sum;

      len_wrap = 1'b0;
      wrap_over = 1'b0;
      wrap_under = 1'b0;
      computed_zero = 1'b0;
      udp_zero = 1'b0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        emitted[s] = prog_ok && (bitmap[index[s]] || push[s]) && !pop[s];
      end
      growth_ip4[IP4A] = growth_behind(ip4_slot[IP4A]);
      growth_ip4[IP4B] = growth_behind(ip4_slot[IP4B]);
      growth_udp = growth_behind(udp_slot);
      phv_out = phv;

      for (int k = 0; k < 2; k++) begin
        update_ip4_len[k]  = emitted[ip4_slot[k]] && ip4_len[k];
        update_ip4_csum[k] = emitted[ip4_slot[k]] && ip4_csum[k];
      end
      update_udp_len  = emitted[udp_slot] && udp_len;
      update_udp_csum = udp_csum && emitted[udp_slot] && emitted[ph_slot];

      // Rewrite the lengths first
      for (int k = 0; k < 2; k++) begin
        if (update_ip4_len[k]) update_length(base[ip4_slot[k]] + 2, growth_ip4[k]);
      end
      if (update_udp_len) update_length(base[udp_slot] + 4, growth_udp);

      // Recompute the IPv4 checksums over the new lengths
      for (int k = 0; k < 2; k++) begin
        if (update_ip4_csum[k]) begin
          set_word(phv_out, base[ip4_slot[k]] + 10, 16'h0000);
          total = range_total(base[ip4_slot[k]], len[ip4_slot[k]]);
          set_word(phv_out, base[ip4_slot[k]] + 10, ~fold(total));
        end
      end

      // Sum the pseudo-header and the emitted bytes of the covered slots
      if (update_udp_csum) begin
        if (ph_ipv6) total = range_total(base[ph_slot] + 8, 32);
        else total = range_total(base[ph_slot] + 12, 8);
        total += 17;
        total += 64'(get_word(phv_out, base[udp_slot] + 4));
        for (int s = udp_slot; s < SLOT_COUNT; s++) begin
          if (emitted[s]) begin
            for (int b = 0; b < len[s]; b++) covered.push_back(phv_out[base[s]+b]);
          end
        end
        covered[6] = 8'h00;
        covered[7] = 8'h00;
        if (covered.size() % 2 != 0) model_error = "covered slots have an odd length";
        for (int b = 0; b + 1 < covered.size(); b += 2) total += 64'({covered[b], covered[b+1]});
        covered_sum = fold(total);

        inverse_csum = ~l4_csum;
        inverse_sum = ~l4_sum;
        computed = ~fold(64'(inverse_csum) + 64'(inverse_sum) + 64'(covered_sum));
        if (l4_csum == 16'h0000) begin
          if (ph_ipv6 && !tunnel) begin
            udp_csum_value = 16'hFFFF;
            udp_zero = 1'b1;
          end else begin
            udp_csum_value = 16'h0000;
          end
        end else if (computed == 16'h0000) begin
          udp_csum_value = 16'hFFFF;
          computed_zero  = 1'b1;
        end else begin
          udp_csum_value = computed;
        end
        set_word(phv_out, base[udp_slot] + 6, udp_csum_value);
      end
    endfunction

    // Mark a byte range taken, failing when any byte is already taken
    static function bit claim(ref bit taken[PHV_SIZE], input int first, input int count);
      if (first + count > PHV_SIZE) return 1'b0;
      for (int b = first; b < first + count; b++) begin
        if (taken[b]) return 1'b0;
      end
      for (int b = first; b < first + count; b++) taken[b] = 1'b1;
      return 1'b1;
    endfunction

    // Find room for an even header
    static function int place(ref bit taken[PHV_SIZE], input int count);
      for (int attempt = 0; attempt < 64; attempt++) begin
        int first = 2 * int'($urandom_range(0, (PHV_SIZE - count) / 2));
        if (claim(taken, first, count)) return first;
      end
      return -1;
    endfunction

    // Pick a length value, now and then close to either end of the range
    static function bit [15:0] random_length();
      case ($urandom_range(
          0, 19
      ))
        0: return 16'($urandom_range(0, 40));
        1: return 16'($urandom_range(65500, 65535));
        default: return 16'($urandom_range(20, 9000));
      endcase
    endfunction

    // Draw push and pop for a used slot
    function void random_flags(int s);
      int draw = $urandom_range(0, 99);
      index[s] = $urandom_range(0, 31);
      push[s]  = (draw >= 70 && draw < 85);
      pop[s]   = (draw >= 85);
    endfunction

    // Put the pseudo-header in the UDP slot and make the slot long enough for it
    function void ph_in_udp_slot(int ph_len);
      ph_slot = udp_slot;
      len[udp_slot] = ph_len + 2 * $urandom_range(0, 4);
    endfunction

    // Draw programs until one fits in the PHV
    function void randomize_case();
      for (int attempt = 0; attempt < 100; attempt++) begin
        draw_case();
        if (model_error == "") return;
      end
    endfunction

    // Draw a program that keeps the commit rules and the no-overlap rule
    function void draw_case();
      bit taken[PHV_SIZE];
      bit named[SLOT_COUNT];
      int free_slots[$];
      int first;

      clear();
      foreach (taken[b]) taken[b] = 1'b0;
      foreach (named[s]) named[s] = 1'b0;
      prog_ok = ($urandom_range(0, 19) != 0);
      for (int i = 0; i < 32; i++) bitmap[i] = ($urandom_range(0, 3) != 0);
      case ($urandom_range(
          0, 9
      ))
        0: l4_csum = 16'h0000;
        1: l4_csum = 16'hFFFF;
        default: l4_csum = 16'($urandom);
      endcase
      l4_sum   = 16'($urandom);

      // Choose the policy slots
      udp_slot = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 31) : $urandom_range(0, 10);
      for (int s = 0; s < SLOT_COUNT; s++) if (s != udp_slot) free_slots.push_back(s);
      free_slots.shuffle();
      ip4_slot[IP4A] = free_slots.pop_front();
      ip4_slot[IP4B] = free_slots.pop_front();
      udp_csum = ($urandom_range(0, 4) != 0);
      udp_len = ($urandom_range(0, 2) != 0);
      ip4_csum[IP4A] = ($urandom_range(0, 3) != 0);
      ip4_len[IP4A] = ($urandom_range(0, 3) != 0);
      ip4_csum[IP4B] = ($urandom_range(0, 2) == 0);
      ip4_len[IP4B] = ($urandom_range(0, 2) == 0);
      ph_ipv6 = ($urandom_range(0, 2) == 0);
      tunnel = 1'($urandom_range(0, 1));

      // Place the UDP header
      len[udp_slot] = 8 + 2 * $urandom_range(0, 8);
      named[udp_slot] = 1'b1;

      // Pick the pseudo-header slot
      if (ph_ipv6) begin
        case ($urandom_range(
            0, 9
        ))
          0: ph_in_udp_slot(40);
          default: ph_slot = free_slots.pop_front();
        endcase
      end else begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4, 5: ph_slot = ip4_slot[IP4A];
          6: ph_slot = ip4_slot[IP4B];
          7: ph_in_udp_slot(20);
          default: ph_slot = free_slots.pop_front();
        endcase
      end

      first = place(taken, len[udp_slot]);
      if (first < 0) model_error = "no room for the UDP header";
      base[udp_slot] = first;
      set_word(phv, first + 4, random_length());

      // Place the IPv4 headers
      for (int k = 0; k < 2; k++) begin
        int s = ip4_slot[k];
        if (ip4_csum[k] || ip4_len[k] || s == ph_slot) begin
          len[s] = 20 + 4 * $urandom_range(0, 10);
          first  = place(taken, len[s]);
          if (first < 0) begin
            len[s] = 20;
            first  = place(taken, 20);
          end
          if (first < 0) model_error = "no room for an IPv4 header";
          base[s]  = first;
          named[s] = 1'b1;
          set_word(phv, first + 2, random_length());
        end
      end

      // Place a separate pseudo-header slot
      if (!named[ph_slot]) begin
        len[ph_slot] = ph_ipv6 ? 40 + 2 * $urandom_range(0, 4) : 20 + 2 * $urandom_range(0, 10);
        first = place(taken, len[ph_slot]);
        if (first < 0) model_error = "no room for the pseudo-header slot";
        base[ph_slot]  = first;
        named[ph_slot] = 1'b1;
      end

      // Fill the other slots
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (named[s]) begin
          random_flags(s);
        end else if ($urandom_range(0, 9) < 3) begin
          push[s] = 1'b1;
          pop[s]  = 1'b1;
        end else if (s > udp_slot) begin
          len[s] = 2 * $urandom_range(1, 20);
          first  = place(taken, len[s]);
          if (first < 0) begin
            push[s] = 1'b1;
            pop[s]  = 1'b1;
          end else begin
            base[s] = first;
            random_flags(s);
          end
        end else begin
          len[s]  = $urandom_range(1, 64);
          base[s] = $urandom_range(0, PHV_SIZE - len[s]);
          random_flags(s);
        end
      end
    endfunction
  endclass

endpackage
