// Framer reference model

package framer_model_pkg;
  import gdp_pkg::*;

  // One expected output beat, with the events due at its handshake
  typedef struct {
    int unsigned            packet;
    logic [BEAT_W-1:0]      data;
    logic [BEAT_BYTES-1:0]  keep;
    logic                   last;
    logic                   user;
    logic                   trunc;
    err_t                   err;
  } exp_beat_t;

  // One expected drop event
  typedef struct {
    int unsigned packet;
    logic        err_pkt;
    err_t        err;
  } exp_drop_t;

  // Draw a random beat of data
  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  // Draw causes the merger may send with the PHV
  function automatic err_t random_phv_causes(int unsigned percent);
    err_t causes = '0;
    if ($urandom_range(99) < percent) begin
      causes.hdr_over = 1'($urandom);
      causes.udp_zero = 1'($urandom);
      causes.len_wrap = 1'($urandom);
      causes.no_prog = 1'($urandom);
    end
    return causes;
  endfunction

  // Draw causes the merger adds on the last beat
  function automatic err_t random_stream_causes(int unsigned percent);
    err_t causes = '0;
    if ($urandom_range(99) < percent) begin
      causes.runt = 1'($urandom);
      causes.tkeep = 1'($urandom);
      causes.in_err = 1'($urandom);
    end
    return causes;
  endfunction

  // One packet as the merger hands it over
  class framer_packet;
    int unsigned  id;
    int unsigned  length;
    int unsigned  max_len;
    err_t         phv_causes;
    err_t         stream_causes;
    byte unsigned bytes[];
    out_beat_t    beats[$];

    function new(int unsigned id, int unsigned length, int unsigned max_len,
                 err_t phv_causes, err_t stream_causes);
      this.id = id;
      this.length = length;
      this.max_len = max_len;
      this.phv_causes = phv_causes;
      this.stream_causes = stream_causes;
      bytes = new[length];
      foreach (bytes[index]) begin
        bytes[index] = 8'($urandom);
      end
      make_beats();
    endfunction

    // Split the bytes into merger beats, with junk in the unused lanes
    function void make_beats();
      int unsigned num_beats = (length == 0) ? 1 : (length + BEAT_BYTES - 1) / BEAT_BYTES;
      beats.delete();
      for (int unsigned beat = 0; beat < num_beats; beat++) begin
        out_beat_t item;
        int unsigned start = beat * BEAT_BYTES;
        int unsigned count = (length - start > BEAT_BYTES) ? BEAT_BYTES : length - start;
        item.data = random_beat();
        for (int unsigned lane = 0; lane < count; lane++) begin
          item.data[8*lane+:8] = bytes[start+lane];
        end
        item.count = COUNT_W'(count);
        item.last = (beat == num_beats - 1);
        item.err = item.last ? (phv_causes | stream_causes) : phv_causes;
        beats.push_back(item);
      end
    endfunction

    // Predict the output beats or the drop from the length rules alone
    function void predict(ref exp_beat_t out_q[$], ref exp_drop_t drop_q[$]);
      int unsigned sent;
      bit          truncated;
      err_t        causes;

      truncated = length > max_len;
      sent = truncated ? max_len : length;
      causes = phv_causes | stream_causes;
      if (truncated) begin
        causes = phv_causes;
        causes.trunc = 1'b1;
      end

      if (sent == 0) begin
        exp_drop_t drop;
        drop.packet = id;
        drop.err_pkt = |causes;
        drop.err = causes;
        drop_q.push_back(drop);
        return;
      end

      for (int unsigned start = 0; start < sent; start += BEAT_BYTES) begin
        exp_beat_t beat;
        int unsigned count = (sent - start > BEAT_BYTES) ? BEAT_BYTES : sent - start;
        beat.packet = id;
        beat.data = '0;
        beat.keep = '0;
        for (int unsigned lane = 0; lane < count; lane++) begin
          beat.data[8*lane+:8] = bytes[start+lane];
          beat.keep[lane] = 1'b1;
        end
        beat.last = (start + count == sent);
        beat.user = beat.last && (causes != '0);
        beat.trunc = beat.last && truncated;
        beat.err = beat.last ? causes : '0;
        out_q.push_back(beat);
      end
    endfunction
  endclass

endpackage
