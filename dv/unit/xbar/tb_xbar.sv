// Header crossbar testbench

module tb_xbar;
  import gdp_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned RANDOM_PACKETS = 3000;
  localparam int unsigned GARBAGE_OFFSET = 256;

  // One packet as the head presents it, with its expected beats
  class xbar_packet;
    int unsigned         id;
    byte unsigned        phv       [    PHV_BYTES];
    bit           [31:0] bitmap;
    bit                  prog_ok;
    bit           [ 4:0] index     [    NUM_SLOTS];
    bit                  push      [    NUM_SLOTS];
    bit                  pop       [    NUM_SLOTS];
    int unsigned         base      [    NUM_SLOTS];
    int unsigned         len       [    NUM_SLOTS];

    bit                  emitted   [    NUM_SLOTS];
    int unsigned         offset    [    NUM_SLOTS];
    int unsigned         total_len;
    int unsigned         hdr_len;
    int unsigned         beats;
    byte unsigned        header    [MAX_HDR_BYTES];
    pkt_ctrl_t           ctrl;
    hdr_map_t            map;
    bit                  failed;

    // Start with every slot unused and a random PHV
    function new(int unsigned packet_id);
      bit [4:0] shuffle;
      id = packet_id;
      shuffle = 5'($urandom());
      prog_ok = 1'b1;
      bitmap = $urandom();
      foreach (phv[b]) phv[b] = 8'($urandom());
      foreach (index[s]) begin
        index[s] = 5'(s) ^ shuffle;
        push[s]  = 1'b1;
        pop[s]   = 1'b1;
        base[s]  = $urandom_range(PHV_BYTES - 1);
        len[s]   = 1;
      end
    endfunction

    // Place a used slot, emitted or not as asked
    function void set_slot(int unsigned s, int unsigned slot_len, bit emit);
      int unsigned kind;
      len[s] = slot_len;
      base[s] = $urandom_range(PHV_BYTES - slot_len);
      kind = $urandom_range(2);
      if (emit) begin
        // Emit through the bitmap or through push
        push[s] = (kind == 0);
        pop[s]  = 1'b0;
        if (kind != 0) bitmap[index[s]] = 1'b1;
      end else begin
        // Drop through pop or through a clear bitmap bit
        push[s] = 1'b0;
        pop[s]  = (kind == 0);
        if (kind != 0) bitmap[index[s]] = 1'b0;
      end
    endfunction

    // Derive the map and the expected header from the slot rules
    function void finish();
      int unsigned running;
      running   = 0;
      total_len = 0;
      foreach (emitted[s]) begin
        emitted[s] = prog_ok && (bitmap[index[s]] || push[s]) && !pop[s];
        offset[s]  = running;
        if (emitted[s]) running += len[s];
      end
      total_len = running;
      hdr_len = (total_len > MAX_HDR_BYTES) ? MAX_HDR_BYTES : total_len;
      beats = (hdr_len == 0) ? 1 : (hdr_len + BEAT_BYTES - 1) / BEAT_BYTES;

      // Expected header bytes
      for (int unsigned g = 0; g < hdr_len; g++) begin
        foreach (emitted[s]) begin
          if (emitted[s] && offset[s] <= g && g < offset[s] + len[s]) begin
            header[g] = phv[base[s]+g-offset[s]];
          end
        end
      end

      // Map as the decoder presents it, with noise where it is unused
      map.hdr_len = HDR_LEN_W'(hdr_len);
      foreach (emitted[s]) begin
        map.emitted[s] = emitted[s] && offset[s] < MAX_HDR_BYTES;
        if (map.emitted[s]) begin
          map.offset[s] = HDR_LEN_W'(offset[s]);
          map.delta[s]  = PHV_ADDR_W'(base[s] - offset[s]);
        end else if ($urandom_range(1) == 0) begin
          map.offset[s] = HDR_LEN_W'(offset[s]);
          map.delta[s]  = PHV_ADDR_W'(base[s] - offset[s]);
        end else begin
          map.offset[s] = HDR_LEN_W'($urandom_range(GARBAGE_OFFSET - 1));
          map.delta[s]  = PHV_ADDR_W'($urandom());
        end
      end

      // Control passes through untouched
      ctrl = '0;
      ctrl.err = err_t'($urandom());
      ctrl.err.hdr_over = total_len > MAX_HDR_BYTES;
      ctrl.err.no_prog = !prog_ok;
      ctrl.offset = 8'($urandom());
      ctrl.hdr_len = HDR_LEN_W'(hdr_len);
    endfunction
  endclass

  // DUT ports
  logic                  clk;
  logic                  rst_n;
  logic                  head_valid;
  logic      [PHV_W-1:0] head_phv;
  hdr_map_t              head_map;
  pkt_ctrl_t             head_ctrl;
  logic                  head_take;
  logic                  beat_valid;
  hdr_beat_t             beat;
  logic                  beat_ready;
  logic                  idle;

  gdp_hdr_xbar u_dut (
      .i_clk       (clk),
      .i_test_enable (1'b0),
      .i_rst_n     (rst_n),
      .i_head_valid(head_valid),
      .i_head_phv  (head_phv),
      .i_head_map  (head_map),
      .i_head_ctrl (head_ctrl),
      .o_head_take (head_take),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .i_beat_ready(beat_ready),
      .o_idle      (idle)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // Stimulus and scoreboard state
  xbar_packet  pending         [$];
  xbar_packet  inflight        [$];
  xbar_packet  head_packet;
  int unsigned packet_count;
  int unsigned cycle_count;
  int unsigned gap_left;
  int unsigned gap_max;
  int unsigned stall_percent;
  int unsigned rx_beat;
  int unsigned passed;
  int unsigned failed;
  int unsigned phase_errors;
  int unsigned last_take_cycle;
  bit          force_ready;
  bit          head_take_seen;

  // Handshake model
  bit          model_x1;
  bit          model_x2;
  int unsigned model_index;

  // Beat hold check
  bit          held;
  hdr_beat_t   held_beat;

  function automatic void report_error(string message);
    phase_errors++;
    if (phase_errors <= 20) $display("  ERROR cycle %0d: %s", cycle_count, message);

    // Stop at the first error when asked, for the planted-fault runs
    if ($test$plusargs("STOP_AT_FAIL")) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  endfunction

  // Present a packet at the head
  function automatic void present(xbar_packet packet);
    head_packet = packet;
    head_valid  = 1'b1;
    foreach (packet.phv[b]) head_phv[8*b+:8] = packet.phv[b];
    head_map  = packet.map;
    head_ctrl = packet.ctrl;
    inflight.push_back(packet);
  endfunction

  function automatic void clear_head();
    head_packet = null;
    head_valid = 1'b0;
    head_phv = {PHV_W{1'bx}};
    head_map = 'x;
    head_ctrl = 'x;
  endfunction

  // Close out a packet whose beats have all arrived
  function automatic void retire(xbar_packet packet);
    if (packet.failed) failed++;
    else passed++;
  endfunction

  // Compare one taken beat with the oldest packet in flight
  function automatic void check_beat(hdr_beat_t seen);
    xbar_packet  packet;
    int unsigned lanes;
    if (inflight.size() == 0) begin
      report_error("beat taken with no packet in flight");
      return;
    end
    packet = inflight[0];
    if (seen.first != (rx_beat == 0) || seen.last != (rx_beat == packet.beats - 1)) begin
      report_error($sformatf(
                   "packet %0d H=%0d beat %0d: first/last %0b%0b, expected %0b%0b",
                   packet.id,
                   packet.hdr_len,
                   rx_beat,
                   seen.first,
                   seen.last,
                   rx_beat == 0,
                   rx_beat == packet.beats - 1
                   ));
      packet.failed = 1'b1;
    end
    if (seen.ctrl != packet.ctrl) begin
      report_error(
          $sformatf(
          "packet %0d beat %0d: ctrl %h, expected %h", packet.id, rx_beat, seen.ctrl, packet.ctrl));
      packet.failed = 1'b1;
    end
    lanes = (packet.hdr_len > BEAT_BYTES * rx_beat) ? packet.hdr_len - BEAT_BYTES * rx_beat : 0;
    if (lanes > BEAT_BYTES) lanes = BEAT_BYTES;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      if (seen.data[8*lane+:8] != packet.header[BEAT_BYTES*rx_beat+lane]) begin
        report_error($sformatf(
                     "packet %0d H=%0d beat %0d lane %0d: data %h, expected %h",
                     packet.id,
                     packet.hdr_len,
                     rx_beat,
                     lane,
                     seen.data[8*lane+:8],
                     packet.header[BEAT_BYTES*rx_beat+lane]
                     ));
        packet.failed = 1'b1;
        break;
      end
    end
    if (seen.last || rx_beat == packet.beats - 1) begin
      if (!seen.last) report_error($sformatf("packet %0d: missing last beat", packet.id));
      void'(inflight.pop_front());
      retire(packet);
      rx_beat = 0;
    end else begin
      rx_beat++;
    end
  endfunction

  // Step the handshake model and compare the outputs for this cycle
  function automatic void check_cycle();
    bit x2_ready;
    bit x1_move;
    bit x1_ready;
    bit issue;
    bit last;
    bit take;

    x2_ready = !model_x2 || beat_ready;
    x1_move = model_x1 && x2_ready;
    x1_ready = !model_x1 || x2_ready;
    issue = head_valid && x1_ready;
    last = head_valid && (model_index == head_packet.beats - 1);
    take = issue && last;

    if (head_take !== take) report_error($sformatf("o_head_take %b, expected %b", head_take, take));
    if (beat_valid !== model_x2) begin
      report_error($sformatf("o_beat_valid %b, expected %b", beat_valid, model_x2));
    end
    if (idle !== (!model_x1 && !model_x2 && model_index == 0)) begin
      report_error($sformatf(
                   "o_idle %b with X1 %b, X2 %b, beat %0d", idle, model_x1, model_x2, model_index));
    end

    // Held beat must not change
    if (held && beat_valid && beat !== held_beat) report_error("beat changed while held");
    held = beat_valid && !beat_ready;
    held_beat = beat;

    if (beat_valid && beat_ready) check_beat(beat);

    model_x2 = x1_move || (model_x2 && !beat_ready);
    model_x1 = issue || (model_x1 && !x2_ready);
    if (issue) model_index = last ? 0 : model_index + 1;
    if (take) last_take_cycle = cycle_count;
  endfunction

  // Run one clock cycle: drive after the falling edge, check before the rising edge
  task automatic run_cycle();
    @(negedge clk);
    cycle_count++;
    if (head_valid && head_take_seen) begin
      clear_head();
      gap_left = $urandom_range(gap_max);
    end
    if (!head_valid && pending.size() > 0) begin
      if (gap_left > 0) gap_left--;
      else present(pending.pop_front());
    end
    beat_ready = force_ready || ($urandom_range(99) >= stall_percent);
    #1;
    check_cycle();
    head_take_seen = head_take;
  endtask

  // Run until every queued packet has left
  task automatic drain(string name);
    int unsigned start;
    start = cycle_count;
    while (pending.size() > 0 || inflight.size() > 0 || head_valid) begin
      run_cycle();
      if (cycle_count - start > DRAIN_LIMIT * (1 + packet_count / 100)) begin
        report_error(
            $sformatf(
            "%s: timeout with %0d queued and %0d in flight", name, pending.size(), inflight.size()
            ));
        break;
      end
    end
  endtask

  // Run until every queued packet has left and fail any bubble between the beats
  task automatic drain_back_to_back(int unsigned total_beats, bit check_head);
    int unsigned start = 0;
    int unsigned taken_beats = 0;
    while (pending.size() > 0 || inflight.size() > 0 || head_valid) begin
      run_cycle();
      if (beat_valid) begin
        if (start == 0) start = cycle_count;
        taken_beats++;
      end else if (start != 0 && taken_beats < total_beats) begin
        report_error($sformatf("bubble after %0d beats", taken_beats));
      end
      if (check_head && head_valid && !head_take) report_error("head waited with ready high");
      if (cycle_count > 100000) break;
    end
    if (taken_beats != total_beats)
      report_error($sformatf("%0d beats, expected %0d", taken_beats, total_beats));
  endtask

  // Count a phase as one check on handshake timing
  function automatic void close_phase(string name);
    if (phase_errors == 0) begin
      passed++;
      $display("%s: handshake and data checks clean", name);
    end else begin
      failed++;
      $display("%s: %0d errors", name, phase_errors);
    end
    phase_errors = 0;
  endfunction

  // Build a packet whose emitted slots have the given lengths
  function automatic xbar_packet packet_of(int unsigned lengths[$], bit scatter = 1'b0);
    xbar_packet  packet;
    int unsigned s;
    packet = new(packet_count++);
    s = 0;
    foreach (lengths[i]) begin
      // Leave a dropped slot between emitted ones now and then
      if (scatter && s < NUM_SLOTS - 1 && $urandom_range(1) == 0) begin
        packet.set_slot(s, $urandom_range(1, 64), 1'b0);
        s++;
      end
      if (s < NUM_SLOTS) packet.set_slot(s, lengths[i], 1'b1);
      s++;
    end
    packet.finish();
    return packet;
  endfunction

  // Split a header length into random slot lengths of 1 to 64
  function automatic xbar_packet packet_with_length(int unsigned total);
    int unsigned lengths[$];
    int unsigned left;
    int unsigned piece;
    left = total;
    while (left > 0) begin
      piece = $urandom_range(1, (left < 64) ? left : 64);
      lengths.push_back(piece);
      left -= piece;
    end
    return packet_of(lengths, 1'b1);
  endfunction

  // Random program, bitmap and PHV
  function automatic xbar_packet random_packet();
    xbar_packet  packet;
    int unsigned used;
    int unsigned s;
    int unsigned slot_len;
    packet = new(packet_count++);
    used   = $urandom_range(8);
    for (int unsigned n = 0; n < used; n++) begin
      s = $urandom_range(NUM_SLOTS - 1);
      case ($urandom_range(
          3
      ))
        0: slot_len = 64;
        1: slot_len = $urandom_range(1, 8);
        default: slot_len = $urandom_range(1, 64);
      endcase
      packet.set_slot(s, slot_len, $urandom_range(3) != 0);
      // Any mix of push, pop and bitmap, including both flags set
      if ($urandom_range(4) == 0) begin
        packet.push[s] = 1'($urandom());
        packet.pop[s]  = 1'($urandom());
      end
    end
    packet.prog_ok = $urandom_range(19) != 0;
    packet.finish();
    return packet;
  endfunction

  function automatic void set_traffic(int unsigned gap, int unsigned stall, bit ready_high);
    gap_max = gap;
    stall_percent = stall;
    force_ready = ready_high;
  endfunction

  // Reset with the head empty
  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    clear_head();
    repeat (cycles) begin
      @(negedge clk);
      beat_ready = 1'b1;
    end
    @(negedge clk);
    rst_n = 1'b1;
    inflight.delete();
    model_x1 = 1'b0;
    model_x2 = 1'b0;
    model_index = 0;
    rx_beat = 0;
    held = 1'b0;
    head_take_seen = 1'b0;
  endtask

  int unsigned directed_lengths[$] = '{0, 1, 63, 64, 65, 128, 191, 192, 2, 127, 129, 100};

  initial begin
    int unsigned seed;
    int unsigned start;
    int unsigned first_valid;
    int unsigned total_beats;
    xbar_packet  packet;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_xbar: seed %0d", seed);

    passed = 0;
    failed = 0;
    phase_errors = 0;
    packet_count = 0;
    cycle_count = 0;
    gap_left = 0;
    set_traffic(0, 0, 1'b1);
    beat_ready = 1'b1;
    apply_reset(4);

    // Latency from an idle crossbar
    $display("latency: head to first beat with the crossbar idle");
    foreach (directed_lengths[i]) begin
      packet = packet_with_length(directed_lengths[i]);
      pending.push_back(packet);
      start = cycle_count + 1;
      first_valid = 0;
      while (pending.size() > 0 || inflight.size() > 0 || head_valid) begin
        run_cycle();
        if (beat_valid && first_valid == 0) first_valid = cycle_count;
        if (cycle_count - start > 20) begin
          report_error("latency packet did not finish");
          break;
        end
      end
      if (first_valid != start + 2) begin
        report_error($sformatf(
                     "H=%0d: first beat %0d cycles after the head, expected 2",
                     packet.hdr_len,
                     first_valid - start
                     ));
      end
      if (last_take_cycle != start + packet.beats - 1) begin
        report_error($sformatf(
                     "H=%0d: take %0d cycles after the head, expected %0d",
                     packet.hdr_len,
                     last_take_cycle - start,
                     packet.beats - 1
                     ));
      end
      repeat (2) run_cycle();
    end
    close_phase("latency");

    // Header lengths at the beat edges
    $display("lengths: H = 0, 1, 63, 64, 65, 128, 191, 192 and others, with stalls");
    set_traffic(2, 30, 1'b0);
    for (int unsigned round = 0; round < 20; round++) begin
      foreach (directed_lengths[i]) pending.push_back(packet_with_length(directed_lengths[i]));
    end
    drain("lengths");
    close_phase("lengths");

    // Slots that start exactly at lane 0 of a beat
    $display("boundaries: slots starting at lane 0 of beats 1 and 2, 64-byte slots");
    set_traffic(1, 25, 1'b0);
    for (int unsigned round = 0; round < 20; round++) begin
      pending.push_back(packet_of('{64, 64, 64}, round[0]));
      pending.push_back(packet_of('{32, 32, 64, 1}, round[0]));
      pending.push_back(packet_of('{63, 1, 63, 1, 64}, round[0]));
      pending.push_back(packet_of('{1, 63, 64}, round[0]));
      pending.push_back(packet_of('{64, 1}, round[0]));
      pending.push_back(packet_of('{8, 8, 8, 8, 8, 8, 8, 8, 64, 64}, round[0]));
    end
    drain("boundaries");
    close_phase("boundaries");

    // Headers cut at 192 bytes
    $display("overlength: H above 192, slots past the cut dropped from the map");
    set_traffic(1, 20, 1'b0);
    for (int unsigned round = 0; round < 20; round++) begin
      pending.push_back(packet_of('{64, 64, 64, 64}, round[0]));
      pending.push_back(packet_of('{60, 60, 60, 60, 60}, round[0]));
      pending.push_back(packet_of('{64, 64, 63, 2, 64, 64}, round[0]));
      pending.push_back(packet_with_length($urandom_range(193, 600)));
    end
    drain("overlength");
    close_phase("overlength");

    // One-beat packets back to back with ready held high
    $display("back-to-back: one-beat packets, one beat per cycle");
    set_traffic(0, 0, 1'b1);
    for (int unsigned n = 0; n < 64; n++) pending.push_back(packet_with_length($urandom_range(64)));
    drain_back_to_back(64, 1'b1);
    close_phase("back-to-back");

    // Long packets back to back with ready held high
    $display("streaming: random packets, no gap, ready high");
    set_traffic(0, 0, 1'b1);
    total_beats = 0;
    for (int unsigned n = 0; n < 200; n++) begin
      packet = random_packet();
      total_beats += packet.beats;
      pending.push_back(packet);
    end
    drain_back_to_back(total_beats, 1'b0);
    close_phase("streaming");

    // Random programs, gaps and stalls
    $display("random: %0d packets with random gaps and stalls", RANDOM_PACKETS);
    for (int unsigned block = 0; block < 6; block++) begin
      set_traffic(block % 3, (block * 17) % 70, 1'b0);
      for (int unsigned n = 0; n < RANDOM_PACKETS / 6; n++) pending.push_back(random_packet());
      drain("random");
      $display("  random block %0d done: gap up to %0d, %0d%% stalls, %0d passed, %0d failed",
               block, gap_max, stall_percent, passed, failed);
    end
    close_phase("random");

    // Reset in the middle of a packet
    $display("reset: reset while a three-beat packet is in progress");
    set_traffic(0, 0, 1'b1);
    pending.push_back(packet_with_length(192));
    run_cycle();
    run_cycle();
    pending.delete();
    apply_reset(2);
    #1;
    if (!idle || beat_valid) report_error("crossbar not idle after reset");
    pending.push_back(packet_with_length(150));
    drain("reset");
    close_phase("reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_xbar: failures");
    $finish;
  end

endmodule
