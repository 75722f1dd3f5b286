// Dynamic segment reference model

`timescale 1ns / 1ps

package stg_dv_dyn_model_pkg;
  import stg_dv_pkg::*;

  // Timing of the dynamic segment, shared by every node
  typedef struct {
    int static_slots;
    int minislots;
    int minislot_len;
    int minislot_ap;
    int rate;
    int tss_len;
    int rate_limit;
  } dyn_timing_t;

  // Dynamic transmit buffer of one node
  typedef struct {
    int node;
    int number;
    int slot_id;
    int cycle_base;
    int repetition;
    bit channel_a;
    bit channel_b;
    int length;
  } dyn_buffer_t;

  // One predicted dynamic frame on one channel
  typedef struct {
    int ch;
    int slot_id;
    int sender;
    int buffer;
    int length;
    int start_ms;
    int rise_ms;
    int next_ms;
    bit cut;
    bit poisoned;
  } dyn_frame_t;

  // One dynamic slot of one channel, from its first minislot to the minislot after its end
  typedef struct {
    int ch;
    int slot_id;
    int start_ms;
    int end_ms;
    int frame;
  } dyn_slot_rec_t;

  // A pending frame held back by the latest-transmit check
  typedef struct {
    int ch;
    int slot_id;
    int sender;
    int buffer;
    int start_ms;
  } dyn_deferred_t;

  // Disturbance of one cycle: a node muted on a channel from a minislot on, a frame cut, or a
  // frame sent whole with its CRC inverted for an uncorrectable payload word
  typedef struct {
    int muted_from[16];
    int cut_slot[2];
    int poisoned_slot[2];
  } dyn_disturb_t;

  // No disturbance
  function automatic dyn_disturb_t quiet();
    dyn_disturb_t d;
    foreach (d.muted_from[i]) d.muted_from[i] = -1;
    d.cut_slot[0] = -1;
    d.cut_slot[1] = -1;
    d.poisoned_slot[0] = -1;
    d.poisoned_slot[1] = -1;
    return d;
  endfunction

  class stg_dv_dyn_model;
    dyn_timing_t t;
    dyn_buffer_t buffers[$];
    bit pending[int];
    int nodes;
    int frames_predicted;
    int frames_deferred;

    function new(dyn_timing_t timing, int nodes);
      t = timing;
      this.nodes = nodes;
      frames_predicted = 0;
      frames_deferred = 0;
    endfunction

    function automatic int key(int node, int number);
      return node * 128 + number;
    endfunction

    function automatic void add_buffer(dyn_buffer_t b);
      buffers.push_back(b);
      pending[key(b.node, b.number)] = 1'b0;
    endfunction

    function automatic void set_pending(int node, int number);
      pending[key(node, number)] = 1'b1;
    endfunction

    function automatic bit is_pending(int node, int number);
      return pending.exists(key(node, number)) && pending[key(node, number)];
    endfunction

    function automatic bit find(int node, int number, output dyn_buffer_t b);
      foreach (buffers[i]) begin
        if (buffers[i].node == node && buffers[i].number == number) begin
          b = buffers[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Bits of a dynamic frame up to the end of the first bit of its closing 0
    function automatic int bits_to_low_end(int length_words);
      return t.tss_len + 3 + 10 * (11 + 2 * length_words);
    endfunction

    // Action point of a minislot in microticks from the segment start
    function automatic longint ap_ut(int ms);
      return longint'(ms * t.minislot_len + t.minislot_ap) * longint'(ut_per_mt(t.rate));
    endfunction

    // Minislot at whose action point the stretched closing 0 of a frame ends: the first action
    // point at or after the end of the first bit of the closing 0 on txd_o. That bit ends one
    // clock after the microtick it would end on, because txd_o starts one clock after the
    // action-point microtick, so an action point on that microtick is too early.
    function automatic int rise_minislot(int start_ms, int length_words);
      longint low_end;
      int ms;
      low_end = ap_ut(start_ms) + 8 * longint'(bits_to_low_end(length_words));
      ms = start_ms + 1;
      while (ap_ut(ms) <= low_end) ms++;
      return ms;
    endfunction

    // Latest-transmit check for a frame whose slot begins with minislot m
    function automatic bit fits(int m, int length_words);
      longint r;
      r = t.rate_limit > 32767 ? 32767 : t.rate_limit;
      return 8 * longint'(bits_to_low_end(length_words)) + r + 1 <=
          longint'(t.minislots - m - 2) * longint'(t.minislot_len) * longint'(ut_per_mt(t.rate));
    endfunction

    // Lowest matching transmit buffer of a node for a dynamic slot on a channel
    function automatic int tx_buffer(int node, int slot_id, int cycle, int ch);
      int best;
      best = -1;
      foreach (buffers[i]) begin
        dyn_buffer_t b;
        int mask;
        b = buffers[i];
        mask = (1 << b.repetition) - 1;
        if (b.node != node || b.slot_id != slot_id) continue;
        if ((cycle & mask) != (b.cycle_base & mask)) continue;
        if (!(ch == 0 ? b.channel_a : b.channel_b)) continue;
        if (best < 0 || b.number < best) best = b.number;
      end
      return best;
    endfunction

    // Walk the minislots of both channels of one cycle in time order. A buffer sent on one channel
    // loses its pending bit when that frame ends, so the other channel sends it too only when its
    // action point comes no later than the one at which the first frame rose.
    function automatic void predict(int cycle, dyn_disturb_t d, output dyn_frame_t frames[$],
                                    output dyn_deferred_t deferred[$],
                                    output dyn_slot_rec_t slots[$]);
      int ms[2];
      int slot_id[2];
      bit done[2];
      int cleared_at[int];
      int muted_from[16];
      frames = {};
      deferred = {};
      slots = {};
      muted_from = d.muted_from;
      for (int ch = 0; ch < 2; ch++) begin
        ms[ch] = 0;
        slot_id[ch] = t.static_slots + 1;
        done[ch] = 1'b0;
      end
      while (!done[0] || !done[1]) begin
        int ch;
        int sender;
        int number;
        ch = done[0] ? 1 : done[1] ? 0 : (ms[1] < ms[0] ? 1 : 0);
        if (ms[ch] >= t.minislots || slot_id[ch] > 2047) begin
          done[ch] = 1'b1;
          continue;
        end
        sender = -1;
        number = -1;
        for (int n = 0; n < nodes; n++) begin
          int b;
          int k;
          b = tx_buffer(n, slot_id[ch], cycle, ch);
          if (b < 0) continue;
          k = key(n, b);
          if (!is_pending(n, b)) continue;
          if (cleared_at.exists(k) && ms[ch] > cleared_at[k]) continue;
          if (muted_from[2*n+ch] >= 0 && ms[ch] >= muted_from[2*n+ch]) continue;
          sender = n;
          number = b;
        end
        if (sender >= 0) begin
          dyn_buffer_t b;
          void'(find(sender, number, b));
          if (!fits(ms[ch], b.length)) begin
            dyn_deferred_t x;
            x.ch = ch;
            x.slot_id = slot_id[ch];
            x.sender = sender;
            x.buffer = number;
            x.start_ms = ms[ch];
            deferred.push_back(x);
            frames_deferred++;
            sender = -1;
          end
        end
        if (sender >= 0) begin
          dyn_frame_t f;
          dyn_buffer_t b;
          dyn_slot_rec_t r;
          int k;
          void'(find(sender, number, b));
          f.ch = ch;
          f.slot_id = slot_id[ch];
          f.sender = sender;
          f.buffer = number;
          f.length = b.length;
          f.start_ms = ms[ch];
          f.rise_ms = rise_minislot(ms[ch], b.length);
          f.next_ms = f.rise_ms + 2;
          f.cut = d.cut_slot[ch] == slot_id[ch];

          // A poisoned frame keeps its length and timing, so it mutes nobody
          f.poisoned = d.poisoned_slot[ch] == slot_id[ch];
          frames.push_back(f);
          frames_predicted++;
          r.ch = ch;
          r.slot_id = slot_id[ch];
          r.start_ms = ms[ch];
          r.end_ms = f.next_ms < t.minislots ? f.next_ms : t.minislots;
          r.frame = frames.size() - 1;
          slots.push_back(r);
          k = key(sender, number);
          if (!cleared_at.exists(k) || cleared_at[k] > f.rise_ms) cleared_at[k] = f.rise_ms;

          // A cut frame mutes the channel of every node, its sender included
          if (f.cut) begin
            for (int n = 0; n < nodes; n++) begin
              if (muted_from[2*n+ch] < 0 || muted_from[2*n+ch] > ms[ch] + 1)
                muted_from[2*n+ch] = ms[ch] + 1;
            end
          end
          ms[ch] = f.next_ms;
        end else begin
          dyn_slot_rec_t r;
          r.ch = ch;
          r.slot_id = slot_id[ch];
          r.start_ms = ms[ch];
          r.end_ms = ms[ch] + 1;
          r.frame = -1;
          slots.push_back(r);
          ms[ch]++;
        end
        slot_id[ch]++;
      end
    endfunction

    // Every buffer that went loses its pending bit
    function automatic void mark_sent(dyn_frame_t frames[$]);
      foreach (frames[i]) pending[key(frames[i].sender, frames[i].buffer)] = 1'b0;
    endfunction
  endclass

endpackage
