// Payload merger test packets and reference model

package tb_merger_pkg;
  import gdp_pkg::*;

  typedef bit [BEAT_W-1:0] beat_data_t;
  typedef bit [BEAT_BYTES-1:0] beat_keep_t;

  // Byte-enable faults a test can ask for
  typedef enum int {
    KEEP_CLEAN,
    KEEP_BAD_MIDDLE,
    KEEP_GAP_LAST,
    KEEP_ZERO_LAST
  } keep_fault_e;

  // Input beat on the payload stream
  typedef struct {
    beat_data_t data;
    beat_keep_t keep;
    bit         last;
    bit         user;
  } in_beat_t;

  // Header beat as the crossbar presents it
  typedef struct {
    hdr_beat_t beat;
    int        packet;
    int        index;
  } xbar_beat_t;

  // Output beat the framer should receive
  typedef struct {
    beat_data_t data;
    int         count;
    bit         last;
    err_t       err;
    int         packet;
  } exp_beat_t;

  class merger_packet;
    int            id;
    int unsigned   hdr_len;
    int unsigned   offset;
    err_t          ctrl_err;
    byte unsigned  hdr[];
    in_beat_t      in_beats[$];
    hdr_beat_t     hdr_beats[$];
    exp_beat_t     exp_beats[$];
    longint        push_cycle;
    longint        hdr_first_cycle;
    longint        out_first_cycle;

    // Build the header, the input beats and the header beats
    function new(int id, int unsigned hdr_len, int unsigned offset, int unsigned in_len,
                 keep_fault_e fault = KEEP_CLEAN, bit user_last = 0, bit user_middle = 0,
                 err_t ctrl_err = '0);
      int unsigned beats;
      int unsigned tail;
      int unsigned hdr_count;

      this.id = id;
      this.hdr_len = hdr_len;
      this.offset = offset;
      this.ctrl_err = ctrl_err;
      push_cycle = -1;
      hdr_first_cycle = -1;
      out_first_cycle = -1;

      // Fill the header
      hdr = new[hdr_len];
      foreach (hdr[i]) hdr[i] = byte'($urandom);

      // Cut the input packet into beats
      beats = (in_len + BEAT_BYTES - 1) / BEAT_BYTES;
      tail = in_len - (beats - 1) * BEAT_BYTES;
      for (int unsigned b = 0; b < beats; b++) begin
        in_beat_t beat;
        for (int w = 0; w < BEAT_W / 32; w++) beat.data[32*w+:32] = $urandom;
        beat.last = (b == beats - 1);
        beat.keep = beat.last ? beat_keep_t'((65'd1 << tail) - 1) : '1;
        beat.user = beat.last ? user_last : user_middle;
        in_beats.push_back(beat);
      end

      // Spoil the byte enables
      case (fault)
        KEEP_BAD_MIDDLE: begin
          int unsigned b;
          b = $urandom_range(beats - 2);
          in_beats[b].keep = beat_keep_t'({$urandom, $urandom});
          if (in_beats[b].keep == '1) in_beats[b].keep[$urandom_range(63)] = 1'b0;
        end
        KEEP_GAP_LAST: begin
          int unsigned hole;
          if (tail < 2) in_beats[beats-1].keep = beat_keep_t'(2);
          else begin
            hole = $urandom_range(tail - 2);
            in_beats[beats-1].keep[hole] = 1'b0;
          end
        end
        KEEP_ZERO_LAST: in_beats[beats-1].keep = '0;
        default: ;
      endcase

      // Cut the header into crossbar beats
      hdr_count = (hdr_len == 0) ? 1 : (hdr_len + BEAT_BYTES - 1) / BEAT_BYTES;
      for (int unsigned k = 0; k < hdr_count; k++) begin
        hdr_beat_t beat;
        for (int w = 0; w < BEAT_W / 32; w++) beat.data[32*w+:32] = $urandom;
        for (int unsigned j = 0; j < BEAT_BYTES; j++) begin
          if (k * BEAT_BYTES + j < hdr_len) beat.data[8*j+:8] = hdr[k*BEAT_BYTES+j];
        end
        beat.first = (k == 0);
        beat.last = (k == hdr_count - 1);
        beat.ctrl.err = ctrl_err;
        beat.ctrl.offset = 8'(offset);
        beat.ctrl.hdr_len = 8'(hdr_len);
        hdr_beats.push_back(beat);
      end

      predict();
    endfunction

    // Take the input bytes the way the spec reads them
    function void input_bytes(ref byte unsigned bytes[$], output bit keep_err, output bit in_err);
      keep_err = 0;
      in_err = 0;
      foreach (in_beats[b]) begin
        int n;
        if (!in_beats[b].last) begin
          n = BEAT_BYTES;
          if (in_beats[b].keep != '1) keep_err = 1;
        end else begin
          n = $countones(in_beats[b].keep);
          if (n == 0) n = 1;
          if (in_beats[b].keep == '0 || in_beats[b].keep != beat_keep_t'((65'd1 << n) - 1)) begin
            keep_err = 1;
          end
          in_err = in_beats[b].user;
        end
        for (int j = 0; j < n; j++) bytes.push_back(in_beats[b].data[8*j+:8]);
      end
    endfunction

    // Predict the output beats from the header and the input packet
    function void predict();
      byte unsigned in_bytes[$];
      byte unsigned out_bytes[$];
      bit keep_err;
      bit in_err;
      bit runt;
      err_t last_err;
      int total;
      int beats;

      input_bytes(in_bytes, keep_err, in_err);
      runt = in_bytes.size() < offset;
      foreach (hdr[i]) out_bytes.push_back(hdr[i]);
      if (!runt) begin
        for (int i = offset; i < in_bytes.size(); i++) out_bytes.push_back(in_bytes[i]);
      end

      last_err = ctrl_err;
      last_err.runt |= runt;
      last_err.tkeep |= keep_err;
      last_err.in_err |= in_err;

      total = out_bytes.size();
      beats = (total == 0) ? 1 : (total + BEAT_BYTES - 1) / BEAT_BYTES;
      exp_beats.delete();
      for (int k = 0; k < beats; k++) begin
        exp_beat_t beat;
        beat.data = '0;
        beat.last = (k == beats - 1);
        beat.count = beat.last ? total - k * BEAT_BYTES : BEAT_BYTES;
        for (int j = 0; j < beat.count; j++) beat.data[8*j+:8] = out_bytes[k*BEAT_BYTES+j];
        beat.err = beat.last ? last_err : ctrl_err;
        beat.packet = id;
        exp_beats.push_back(beat);
      end
    endfunction

    function int unsigned in_len();
      byte unsigned bytes[$];
      bit keep_err;
      bit in_err;
      input_bytes(bytes, keep_err, in_err);
      return bytes.size();
    endfunction

    function string describe();
      return $sformatf("packet %0d: H=%0d P=%0d L=%0d input beats=%0d", id, hdr_len, offset, in_len(),
                       in_beats.size());
    endfunction
  endclass

endpackage
