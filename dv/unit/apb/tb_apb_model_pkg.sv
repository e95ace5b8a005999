// Register file reference model

package tb_apb_model_pkg;

  import gdp_pkg::*;

  // Byte offsets
  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_CTRL = 12'h004;
  localparam bit [11:0] ADDR_STATUS = 12'h008;
  localparam bit [11:0] ADDR_SWAP = 12'h00C;
  localparam bit [11:0] ADDR_MAX_LEN = 12'h010;
  localparam bit [11:0] ADDR_ERR_STATUS = 12'h014;
  localparam bit [11:0] ADDR_PROG_VALID = 12'h018;
  localparam bit [11:0] ADDR_PKT_IN = 12'h020;
  localparam bit [11:0] ADDR_PKT_OUT = 12'h024;
  localparam bit [11:0] ADDR_ERRORS = 12'h028;
  localparam bit [11:0] ADDR_TRUNCS = 12'h02C;
  localparam bit [11:0] ADDR_DROPS = 12'h030;
  localparam bit [11:0] ADDR_CNT_CLEAR = 12'h034;
  localparam bit [11:0] ADDR_COMMIT = 12'h040;
  localparam bit [11:0] ADDR_READBACK = 12'h044;
  localparam bit [11:0] ADDR_STAGE_SLOT = 12'h100;
  localparam bit [11:0] ADDR_STAGE_POLICY = 12'h180;

  // Defined bits of the RW registers
  localparam bit [31:0] CTRL_BITS = 32'h0000_0001;
  localparam bit [31:0] MAX_LEN_BITS = 32'h0000_3FFF;
  localparam bit [31:0] ERR_STATUS_BITS = 32'h0000_00FF;
  localparam bit [31:0] SLOT_BITS_USED = 32'h031F_7FFF;
  localparam bit [31:0] POLICY_BITS_USED = 32'h7F7F_7F7F;

  // Counter order, also the CNT_CLEAR bit order
  localparam int COUNTER_PKT_IN = 0;
  localparam int COUNTER_PKT_OUT = 1;
  localparam int COUNTER_ERRORS = 2;
  localparam int COUNTER_TRUNCS = 3;
  localparam int COUNTER_DROPS = 4;
  localparam int NUM_COUNTERS = 5;

  // Expected outcome of one APB transfer
  typedef struct {
    bit [31:0] data;
    bit        error;
    int        cycles;
    bit        table_write;
    bit [4:0]  table_addr;
    bit        table_read;
  } response_t;

  // One program in register images
  typedef struct {
    bit [31:0] slot[32];
    bit [31:0] policy;
  } image_prog_t;

  // Slot fields
  function automatic int slot_base(bit [31:0] image);
    return int'(image[7:0]);
  endfunction

  function automatic int slot_len(bit [31:0] image);
    return int'(image[14:8]);
  endfunction

  function automatic int slot_index(bit [31:0] image);
    return int'(image[20:16]);
  endfunction

  function automatic bit slot_push(bit [31:0] image);
    return image[24];
  endfunction

  function automatic bit slot_pop(bit [31:0] image);
    return image[25];
  endfunction

  function automatic bit slot_used(bit [31:0] image);
    return !(image[24] && image[25]);
  endfunction

  function automatic bit [31:0] make_slot(int base, int len, int index, bit push, bit pop);
    bit [31:0] image;
    image = '0;
    image[7:0] = base[7:0];
    image[14:8] = len[6:0];
    image[20:16] = index[4:0];
    image[24] = push;
    image[25] = pop;
    return image;
  endfunction

  // Policy fields, n = 0 IP4A, 1 IP4B, 2 UDP, 3 PH, one byte each
  function automatic int policy_slot(bit [31:0] image, int n);
    return int'(image[8*n +: 5]);
  endfunction

  function automatic bit policy_csum(bit [31:0] image, int n);
    return image[8*n + 5];
  endfunction

  function automatic bit policy_len(bit [31:0] image, int n);
    return image[8*n + 6];
  endfunction

  function automatic bit policy_ph_ipv6(bit [31:0] image);
    return image[29];
  endfunction

  // Convert images to the array word of gdp_pkg
  function automatic prog_t to_prog_word(image_prog_t staged);
    prog_t word;
    for (int s = 0; s < 32; s++) begin
      word.slots[s].len_m1 = 6'((slot_len(staged.slot[s]) - 1) & 63);
      word.slots[s].base = 8'(slot_base(staged.slot[s]));
      word.slots[s].pop = slot_pop(staged.slot[s]);
      word.slots[s].push = slot_push(staged.slot[s]);
      word.slots[s].index = 5'(slot_index(staged.slot[s]));
    end
    word.policy.ip4a_slot = 5'(policy_slot(staged.policy, 0));
    word.policy.ip4a_csum = policy_csum(staged.policy, 0);
    word.policy.ip4a_len = policy_len(staged.policy, 0);
    word.policy.ip4b_slot = 5'(policy_slot(staged.policy, 1));
    word.policy.ip4b_csum = policy_csum(staged.policy, 1);
    word.policy.ip4b_len = policy_len(staged.policy, 1);
    word.policy.udp_slot = 5'(policy_slot(staged.policy, 2));
    word.policy.udp_csum = policy_csum(staged.policy, 2);
    word.policy.udp_len = policy_len(staged.policy, 2);
    word.policy.ph_slot = 5'(policy_slot(staged.policy, 3));
    word.policy.ph_ipv6 = staged.policy[29];
    word.policy.tunnel = staged.policy[30];
    return word;
  endfunction

  // Commit rules, returns the first broken rule or "" when all hold
  function automatic string broken_rule(image_prog_t staged);
    bit        named[3];
    int        slot[4];
    bit [31:0] image;
    int        base;
    int        len;

    for (int n = 0; n < 4; n++) begin
      slot[n] = policy_slot(staged.policy, n);
    end
    for (int n = 0; n < 3; n++) begin
      named[n] = policy_csum(staged.policy, n) || policy_len(staged.policy, n);
    end

    for (int s = 0; s < 32; s++) begin
      image = staged.slot[s];
      if (slot_used(image)) begin
        len = slot_len(image);
        if (len < 1 || len > 64 || slot_base(image) + len > 224) begin
          return $sformatf("R1 slot %0d", s);
        end
      end
    end

    for (int n = 0; n < 2; n++) begin
      if (named[n]) begin
        image = staged.slot[slot[n]];
        base = slot_base(image);
        len = slot_len(image);
        if (!slot_used(image) || base % 2 != 0 || len < 20 || len > 60 || len % 4 != 0) begin
          return $sformatf("R2 IP4%s", n == 0 ? "A" : "B");
        end
      end
    end

    if (named[2]) begin
      image = staged.slot[slot[2]];
      if (!slot_used(image) || slot_len(image) < 8) begin
        return "R3 UDP slot";
      end
      for (int s = slot[2]; s < 32; s++) begin
        image = staged.slot[s];
        if (slot_used(image) && (slot_base(image) % 2 != 0 || slot_len(image) % 2 != 0)) begin
          return $sformatf("R3 slot %0d", s);
        end
      end
    end

    if (policy_csum(staged.policy, 2)) begin
      image = staged.slot[slot[3]];
      if (!slot_used(image) || slot_base(image) % 2 != 0
          || slot_len(image) < (policy_ph_ipv6(staged.policy) ? 40 : 20)) begin
        return "R4 PH slot";
      end
    end

    if (named[0] && named[1] && slot[0] == slot[1]) begin
      return "R5 IP4A is IP4B";
    end
    if (named[2] && named[0] && slot[0] == slot[2]) begin
      return "R5 IP4A is UDP";
    end
    if (named[2] && named[1] && slot[1] == slot[2]) begin
      return "R5 IP4B is UDP";
    end
    return "";
  endfunction

  class apb_model;
    bit          enable;
    bit [13:0]   max_len;
    bit          active_bank;
    bit [31:0]   prog_valid;
    bit [7:0]    err_status;
    bit [31:0]   counter[NUM_COUNTERS];
    image_prog_t staging;
    image_prog_t entry[32];
    bit          idle;
    int          commits;
    int          readbacks;
    string       last_rule;

    function new();
      idle = 1'b1;
      reset();
    endfunction

    // Reset keeps the table entries
    function void reset();
      enable = 1'b0;
      max_len = 14'd9344;
      active_bank = 1'b0;
      prog_valid = '0;
      err_status = '0;
      foreach (counter[c]) begin
        counter[c] = '0;
      end
      foreach (staging.slot[s]) begin
        staging.slot[s] = '0;
      end
      staging.policy = '0;
    endfunction

    function int shadow_addr(int prog);
      return (active_bank ? 0 : 16) + prog;
    endfunction

    // Events of one cycle, applied after the access of that cycle
    function void count(bit pkt_in, frame_event_t frame);
      if (pkt_in) counter[COUNTER_PKT_IN]++;
      if (frame.pkt_out) counter[COUNTER_PKT_OUT]++;
      if (frame.err_pkt) counter[COUNTER_ERRORS]++;
      if (frame.trunc) counter[COUNTER_TRUNCS]++;
      if (frame.drop) counter[COUNTER_DROPS]++;
      if (frame.err_pkt) err_status |= frame.err;
    endfunction

    function response_t access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strobe);
      response_t  response;
      bit [31:0]  mask;
      bit [31:0]  merged;
      bit [11:0]  offset;
      bit         command;
      int         prog;
      int         slot;

      response = '{data: '0, error: 1'b0, cycles: 1, table_write: 1'b0, table_addr: '0,
                   table_read: 1'b0};
      offset = {addr[11:2], 2'b00};
      for (int lane = 0; lane < 4; lane++) begin
        mask[8*lane +: 8] = {8{strobe[lane]}};
      end
      command = write && strobe[0];
      prog = int'(wdata[3:0]);

      // Staging buffer
      if (offset >= ADDR_STAGE_SLOT && offset < ADDR_STAGE_SLOT + 12'h080) begin
        slot = int'(offset - ADDR_STAGE_SLOT) / 4;
        if (write) begin
          merged = (staging.slot[slot] & ~mask) | (wdata & mask);
          staging.slot[slot] = merged & SLOT_BITS_USED;
        end else begin
          response.data = staging.slot[slot];
        end
        return response;
      end

      case (offset)
        ADDR_ID: begin
          if (write) response.error = 1'b1;
          else response.data = 32'h4744_0100;
        end
        ADDR_CTRL: begin
          if (write) begin
            if (strobe[0]) enable = wdata[0];
          end else begin
            response.data = {31'd0, enable};
          end
        end
        ADDR_STATUS: begin
          if (write) response.error = 1'b1;
          else response.data = {30'd0, idle, active_bank};
        end
        ADDR_SWAP: begin
          if (command && wdata[0]) active_bank = !active_bank;
        end
        ADDR_MAX_LEN: begin
          if (write) begin
            merged = (({18'd0, max_len}) & ~mask) | (wdata & mask);
            merged &= MAX_LEN_BITS;
            if (merged < 64) response.error = 1'b1;
            else max_len = merged[13:0];
          end else begin
            response.data = {18'd0, max_len};
          end
        end
        ADDR_ERR_STATUS: begin
          if (write) begin
            if (strobe[0]) err_status &= ~wdata[7:0];
          end else begin
            response.data = {24'd0, err_status};
          end
        end
        ADDR_PROG_VALID: begin
          if (write) response.error = 1'b1;
          else response.data = prog_valid;
        end
        ADDR_PKT_IN, ADDR_PKT_OUT, ADDR_ERRORS, ADDR_TRUNCS, ADDR_DROPS: begin
          if (write) response.error = 1'b1;
          else response.data = counter[(offset - ADDR_PKT_IN) / 4];
        end
        ADDR_CNT_CLEAR: begin
          if (command) begin
            for (int c = 0; c < NUM_COUNTERS; c++) begin
              if (wdata[c]) counter[c] = '0;
            end
          end
        end
        ADDR_COMMIT: begin
          if (command) begin
            response.cycles = 2;
            last_rule = broken_rule(staging);
            if (last_rule == "") begin
              entry[shadow_addr(prog)] = staging;
              prog_valid[shadow_addr(prog)] = 1'b1;
              response.table_write = 1'b1;
              response.table_addr = 5'(shadow_addr(prog));
              commits++;
            end else begin
              response.error = 1'b1;
            end
          end
        end
        ADDR_READBACK: begin
          if (command) begin
            response.cycles = 3;
            response.table_read = 1'b1;
            response.table_addr = 5'(shadow_addr(prog));
            readbacks++;
            if (prog_valid[shadow_addr(prog)]) begin
              staging = entry[shadow_addr(prog)];
            end else begin
              response.error = 1'b1;
            end
          end
        end
        ADDR_STAGE_POLICY: begin
          if (write) begin
            merged = (staging.policy & ~mask) | (wdata & mask);
            staging.policy = merged & POLICY_BITS_USED;
          end else begin
            response.data = staging.policy;
          end
        end
        default: response.error = 1'b1;
      endcase
      return response;
    endfunction
  endclass

endpackage
